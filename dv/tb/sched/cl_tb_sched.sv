// Unit testbench of cl_sched
`timescale 1ns / 100ps

module cl_tb_sched;

  import cl_pkg::*;
  import cl_job_pkg::*;

  localparam int unsigned Reuses = 15;
  localparam int unsigned RotateLimit = (Reuses + 2) * CL_JOBS;
  localparam longint unsigned CycleLimit = 200_000;
  localparam int unsigned Wait = 2_000;
  localparam realtime ClockPeriod = 10;
  // The free list takes one context a cycle after reset, so a descriptor
  // offered from the first cycle waits this long
  localparam int unsigned FillCycles = CL_JOBS;
  localparam int unsigned CutCycles = 20;

  // The watchdog age is built 3 bits wide with units of 256 cycles, so its
  // count wraps every 2,048 cycles and a test can go past it. Only
  // watchdog_age turns the watchdog on.
  localparam int unsigned AgeBits = 3;
  localparam int unsigned UnitBits = 8;
  localparam int unsigned UnitCycles = 1 << UnitBits;
  localparam int unsigned AgeUnits = 1 << AgeBits;
  localparam int unsigned MaxLimit = (1 << (AgeBits - 1)) - 1;
  localparam int unsigned AgedJobs = 2 * AgeUnits;
  // One abort from its pick to the completion, with margin
  localparam int unsigned AbortCycles = 32;

  // Clock, reset and checks
  `include "cl_tb_clock.svh"
  `include "cl_tb_check.svh"

  // Design under test
  cl_cfg_t                                 cfg;
  logic                                    desc_valid;
  logic                                    desc_ready;
  cl_desc_t                                desc;
  logic                                    cpl_valid;
  logic                                    cpl_ready;
  cl_cpl_t                                 cpl;
  logic                                    sense_cmd_valid;
  logic                                    sense_cmd_ready;
  cl_sense_cmd_t                           sense_cmd;
  logic                                    sense_done_valid;
  logic                                    sense_done_ready;
  cl_sense_done_t                          sense_done;
  logic                                    slot_free_valid;
  cl_slot_free_t                           slot_free;
  logic                                    hist_upd_valid;
  cl_hist_update_t                         hist_upd;
  logic                                    dec_req_valid;
  logic                                    dec_req_ready;
  cl_dec_req_t                             dec_req;
  logic                                    dmem_evt_ready;
  logic                                    post_result_ready;
  logic                                    valley_req_valid;
  logic                                    valley_req_ready;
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
  logic                                    log_ready;
  cl_log_t                                 log_entry;

  cl_sched #(
      .WATCHDOG_AGE_BITS (AgeBits),
      .WATCHDOG_UNIT_BITS(UnitBits)
  ) u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .cfg_i               (cfg),
      .desc_valid_i        (desc_valid),
      .desc_ready_o        (desc_ready),
      .desc_i              (desc),
      .cpl_valid_o         (cpl_valid),
      .cpl_ready_i         (cpl_ready),
      .cpl_o               (cpl),
      .sense_cmd_valid_o   (sense_cmd_valid),
      .sense_cmd_ready_i   (sense_cmd_ready),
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
      .dec_req_ready_i     (dec_req_ready),
      .dec_req_o           (dec_req),
      .dmem_evt_valid_i    (1'b0),
      .dmem_evt_ready_o    (dmem_evt_ready),
      .dmem_evt_i          ('0),
      .post_result_valid_i (1'b0),
      .post_result_ready_o (post_result_ready),
      .post_result_i       ('0),
      .valley_req_valid_o  (valley_req_valid),
      .valley_req_ready_i  (valley_req_ready),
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
      .log_ready_i         (log_ready),
      .log_o               (log_entry)
  );

  // Jobs by tag. The block field and output address of a descriptor (and the
  // list address of a stripe) are the tag too, so commands name their job.
  typedef struct {
    cl_step_e   step;
    bit         done;
    cl_status_e status;
    cl_job_t    context_index;
    bit         owned;
    cl_jobref_t owner;
    int         commands;
    int         decodes;
    int         searches;
    cl_role_t   first_role;
    int         senses;
  } job_t;

  job_t jobs[int unsigned];
  longint unsigned done_cycle[int unsigned];
  int unsigned next_tag;

  // A valley search request names its owner only, which maps to the job that
  // last sent a command under it
  int unsigned owner_tag[int unsigned];

  // Tags in the order their requests went out, and the owners of the slot
  // claims not yet matched to a job
  int unsigned granted[$];
  int unsigned sensed[$];
  int unsigned decoded[$];
  int unsigned searched[$];
  int unsigned completed[$];
  cl_jobref_t claims[$];

  function automatic cl_desc_t make_desc(int unsigned tag, cl_step_e step, bit bad);
    cl_desc_t value;
    value = '0;
    value.desc_tag = 16'(tag);
    value.block = cl_block_t'(tag);
    value.out_addr = 32'(tag) << CL_ADDR_LSB;
    value.hard_addr = 32'(tag) << CL_ADDR_LSB;
    value.step_mask = bad ? '0 : cl_step_mask_t'(1 << int'(step));
    if (step == CL_STEP_XOR) begin
      value.stripe_addr = 32'(tag) << CL_ADDR_LSB;
      value.stripe_members = 5'd2;
    end
    return value;
  endfunction

  // Sweep senses of one valley command, lower and upper pages
  localparam int unsigned SweepSenses = 2 * CL_SWEEP_POSITIONS;

  function automatic int command_senses(cl_sense_cmd_t command);
    int count;
    count = 1;
    if (command.role == CL_ROLE_VALLEY_BASE) count = SweepSenses;
    if (command.step == CL_STEP_SOFT2) count = 3;
    return count;
  endfunction

  function automatic int unsigned new_job(cl_step_e step);
    int unsigned tag;
    tag = next_tag++;
    jobs[tag] = '{
        step: step,
        done: 1'b0,
        status: CL_STATUS_DELIVERED,
        context_index: '0,
        owned: 1'b0,
        owner: '0,
        commands: 0,
        decodes: 0,
        searches: 0,
        first_role: CL_ROLE_READ,
        senses: 0
    };
    return tag;
  endfunction

  // Descriptors. An offer that is not taken within the limit stays up.
  task automatic offer_desc(cl_step_e step, bit bad, int unsigned limit, output int unsigned tag,
                            output bit taken);
    int unsigned waited;
    tag = new_job(step);
    @(negedge clk);
    desc_valid = 1'b1;
    desc = make_desc(tag, step, bad);
    #4;
    waited = 0;
    while (!desc_ready && (waited < limit)) begin
      @(negedge clk);
      #4;
      waited++;
    end
    taken = desc_ready;
    if (taken) begin
      @(negedge clk);
      desc_valid = 1'b0;
    end
  endtask

  task automatic take_desc();
    int unsigned waited;
    waited = 0;
    #4;
    while (!desc_ready && (waited < Wait)) begin
      @(negedge clk);
      #4;
      waited++;
    end
    check(desc_ready, "offered descriptor taken");
    @(negedge clk);
    desc_valid = 1'b0;
  endtask

  task automatic send_desc(cl_step_e step, bit bad, output int unsigned tag);
    bit taken;
    offer_desc(step, bad, Wait, tag, taken);
    if (!taken) take_desc();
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

  // Inputs change on the falling edge and their ready is sampled 4 ns later,
  // once the DUT's combinational paths have settled
  task automatic wait_ready(ref logic ready);
    #4;
    while (!ready) begin
      @(negedge clk);
      #4;
    end
  endtask

  task automatic send_abort(int unsigned tag);
    @(negedge clk);
    abort_req_valid = 1'b1;
    abort_req_tag   = 16'(tag);
    wait_ready(abort_req_ready);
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
    wait_ready(sense_done_ready);
    @(negedge clk);
    sense_done_valid = 1'b0;
  endtask

  // The withdrawn result cl_sense gives a sense of an aborted job, with the
  // slot it took for a staged read
  task automatic send_withdrawn(int unsigned tag, cl_slot_t slot);
    @(negedge clk);
    sense_done_valid = 1'b1;
    sense_done = '0;
    sense_done.owner = jobs[tag].owner;
    sense_done.role = jobs[tag].first_role;
    sense_done.slot = slot;
    sense_done.ok = 1'b0;
    sense_done.reason = CL_REASON_NONE;
    wait_ready(sense_done_ready);
    @(negedge clk);
    sense_done_valid = 1'b0;
    jobs[tag].senses = 0;
  endtask

  // Every sense of the job's commands so far comes back good
  task automatic return_senses(int unsigned tag);
    for (int r = 0; r < jobs[tag].senses; r++) begin
      send_sense_done(jobs[tag].owner, cl_role_t'(int'(jobs[tag].first_role) + r));
    end
    jobs[tag].senses = 0;
  endtask

  task automatic send_list_error(cl_jobref_t owner);
    @(negedge clk);
    xor_evt_valid = 1'b1;
    xor_evt = '0;
    xor_evt.kind = CL_XOR_EVT_LIST_ERROR;
    xor_evt.owner = owner;
    wait_ready(xor_evt_ready);
    @(negedge clk);
    xor_evt_valid = 1'b0;
  endtask

  // Monitors
  always @(posedge clk) begin
    if (rst_n && cpl_valid && cpl_ready) begin
      int unsigned tag;
      tag = cpl.desc_tag;
      check(jobs.exists(tag) && !jobs[tag].done, $sformatf("one completion of job %0d", tag));
      if (jobs.exists(tag)) begin
        jobs[tag].done = 1'b1;
        jobs[tag].status = cpl.status;
        jobs[tag].context_index = cpl.job;
        done_cycle[tag] = cycle;
        completed.push_back(tag);
      end
    end
    if (rst_n && soft_claim_valid) begin
      claims.push_back(soft_claim.owner);
    end
    // A claim names the owner only. The SOFT2 command that follows it names
    // the job, and claims and commands go out in the same order.
    if (rst_n && sense_cmd_valid && sense_cmd_ready) begin
      int unsigned tag;
      tag = sense_cmd.block;
      check(jobs.exists(tag) && (jobs[tag].commands == 0), $sformatf(
            "one sense command of job %0d", tag));
      if (sense_cmd.step == CL_STEP_SOFT2) begin
        check((claims.size() != 0) && (claims[0] == sense_cmd.owner), $sformatf(
              "SOFT2 command of job %0d after its slot claim", tag));
        if (claims.size() != 0) void'(claims.pop_front());
        granted.push_back(tag);
      end
      if (jobs.exists(tag)) begin
        jobs[tag].commands++;
        jobs[tag].owned = 1'b1;
        jobs[tag].owner = sense_cmd.owner;
        jobs[tag].first_role = sense_cmd.role;
        jobs[tag].senses += command_senses(sense_cmd);
        owner_tag[32'(sense_cmd.owner)] = tag;
        sensed.push_back(tag);
      end
    end
    if (rst_n && dec_req_valid && dec_req_ready) begin
      int unsigned tag;
      tag = dec_req.ctx.out_addr >> CL_ADDR_LSB;
      check(jobs.exists(tag) && (jobs[tag].decodes == 0), $sformatf("one decode of job %0d", tag));
      if (jobs.exists(tag)) begin
        jobs[tag].decodes++;
        jobs[tag].owner = dec_req.ctx.owner;
        decoded.push_back(tag);
      end
    end
    if (rst_n && valley_req_valid && valley_req_ready) begin
      int unsigned tag;
      tag = owner_tag.exists(32'(valley_req.owner)) ? owner_tag[32'(valley_req.owner)] : 0;
      check((tag != 0) && (jobs[tag].searches == 0), $sformatf("one search of job %0d", tag));
      if (tag != 0) begin
        jobs[tag].searches++;
        searched.push_back(tag);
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

  // Log entries, and the cycles of each abort from its pick to the abort on
  // the unit port and to its completion request
  cl_log_t         logged            [$];
  longint unsigned abort_grant_cycle;
  int unsigned     abort_out_max;
  int unsigned     abort_done_max;
  int unsigned     aborts_done;
  logic            done_request_q;

  initial begin
    abort_out_max  = 0;
    abort_done_max = 0;
    aborts_done    = 0;
  end

  always @(posedge clk) begin
    if (rst_n && log_valid && log_ready) logged.push_back(log_entry);
    done_request_q <= rst_n && u_dut.abort_done_request;
    if (rst_n && u_dut.abort_grant) abort_grant_cycle = cycle;
    if (rst_n && abort.valid && (cycle - abort_grant_cycle > abort_out_max)) begin
      abort_out_max = cycle - abort_grant_cycle;
    end
    if (rst_n && u_dut.abort_done_request && !done_request_q) begin
      aborts_done++;
      if (cycle - abort_grant_cycle > abort_done_max) abort_done_max = cycle - abort_grant_cycle;
    end
  end

  task automatic report_aborts(string what);
    $display(
        "tb_sched: %s, %0d aborts, at most %0d cycles from the pick to the abort out and %0d to the completion request",
        what, aborts_done, abort_out_max, abort_done_max);
    check(abort_done_max <= AbortCycles, $sformatf(
          "aborts done within %0d cycles of their pick, at most %0d", AbortCycles, abort_done_max));
  endtask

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
  task automatic check_order(string what, int unsigned given[$], int unsigned first,
                             int unsigned second, int unsigned third);
    int unsigned expected[$];
    int unsigned seen[$];
    expected = '{first, second, third};
    foreach (given[i]) begin
      if (given[i] inside {first, second, third}) seen.push_back(given[i]);
    end
    check(seen == expected, $sformatf(
          "%s in request order: expected %p, given %p", what, expected, seen));
  endtask

  task automatic check_quarantined(int unsigned expected, string what);
    check(quarantined == CL_JOB_COUNT_BITS'(expected), $sformatf(
          "%s, %0d quarantined", what, quarantined));
  endtask

  // Each wrap test blocks the consumer of one queue, queues three waiting
  // jobs and aborts the middle one, so its entry is left dead behind a live
  // head. If the aborted job's context is freed, the rotation reuses it until
  // its next job carries the aborted job's generation again. The waiting jobs
  // must still be served once each, in the order in which they asked.
  typedef enum int unsigned {
    QUEUE_SOFT,
    QUEUE_XOR,
    QUEUE_SENSE,
    QUEUE_DECODE,
    QUEUE_VALLEY
  } queue_e;

  typedef int unsigned tag_list_t[$];

  typedef struct {
    cl_step_e step;
    string    request;
    string    item;
    string    order;
  } queue_info_t;

  function automatic queue_info_t queue_info(queue_e queue);
    case (queue)
      QUEUE_SOFT: return '{CL_STEP_SOFT2, "", "", "soft slots"};
      QUEUE_XOR: return '{CL_STEP_XOR, "", "", "XOR lanes"};
      QUEUE_SENSE: return '{CL_STEP_RETRY, "command", "read", "sense commands"};
      QUEUE_DECODE: return '{CL_STEP_HARD, "decode request", "decode", "decode requests"};
      default: return '{CL_STEP_VALLEY, "search request", "search", "valley searches"};
    endcase
  endfunction

  // The soft slots and XOR lanes are held by jobs, the other queues by their
  // port's ready
  function automatic bit port_queue(queue_e queue);
    return queue inside {QUEUE_SENSE, QUEUE_DECODE, QUEUE_VALLEY};
  endfunction

  task automatic set_port_ready(queue_e queue, logic ready);
    @(negedge clk);
    case (queue)
      QUEUE_SENSE: sense_cmd_ready = ready;
      QUEUE_DECODE: dec_req_ready = ready;
      default: valley_req_ready = ready;
    endcase
  endtask

  function automatic bit holder_waits(queue_e queue, int unsigned holder);
    case (queue)
      QUEUE_SENSE: return sense_cmd_valid && (sense_cmd.block == cl_block_t'(holder));
      QUEUE_DECODE: return dec_req_valid && (dec_req.ctx.out_addr == (32'(holder) << CL_ADDR_LSB));
      default: return valley_req_valid && (valley_req.owner == jobs[holder].owner);
    endcase
  endfunction

  function automatic int requests_sent(queue_e queue, int unsigned tag);
    case (queue)
      QUEUE_SENSE: return jobs[tag].commands;
      QUEUE_DECODE: return jobs[tag].decodes;
      default: return jobs[tag].searches;
    endcase
  endfunction

  function automatic tag_list_t requests_given(queue_e queue);
    case (queue)
      QUEUE_SENSE: return sensed;
      QUEUE_DECODE: return decoded;
      QUEUE_VALLEY: return searched;
      default: return granted;
    endcase
  endfunction

  // A VALLEY job searches once its sweep senses are back
  task automatic send_valley(output int unsigned tag);
    int unsigned waited;
    send_desc(CL_STEP_VALLEY, 1'b0, tag);
    waited = 0;
    while ((jobs[tag].commands == 0) && (waited < Wait)) begin
      @(posedge clk);
      waited++;
    end
    check(jobs[tag].senses == SweepSenses, $sformatf("job %0d sent its sweep", tag));
    return_senses(tag);
  endtask

  task automatic send_job(queue_e queue, output int unsigned tag);
    if (queue == QUEUE_VALLEY) send_valley(tag);
    else send_desc(queue_info(queue).step, 1'b0, tag);
  endtask

  // Holders
  task automatic hold_queue(queue_e queue, output int unsigned holders[$]);
    int unsigned tag;
    int unsigned count;
    holders.delete();
    if (port_queue(queue)) begin
      set_port_ready(queue, 1'b0);
      send_job(queue, tag);
      holders.push_back(tag);
    end else begin
      // Every slot or lane held, the soft holders with their senses out
      count = (queue == QUEUE_SOFT) ? CL_SOFT_SLOTS : CL_XOR_LANES;
      for (int unsigned n = 0; n < count; n++) begin
        send_job(queue, tag);
        holders.push_back(tag);
      end
      settle();
      foreach (holders[h]) begin
        tag = holders[h];
        if (queue == QUEUE_SOFT) begin
          check(jobs[tag].senses == 3, $sformatf("holder %0d has its senses out", tag));
        end else begin
          check(jobs[tag].owned, $sformatf("holder %0d has a lane", tag));
        end
      end
    end
  endtask

  task automatic release_queue(queue_e queue, int unsigned holders[$], int unsigned first);
    case (queue)
      QUEUE_SOFT: begin
        // Slots come back one at a time
        for (int unsigned s = 0; s < 3; s++) begin
          send_abort(holders[s]);
          wait_done(holders[s]);
          return_senses(holders[s]);
          settle();
        end
      end
      QUEUE_XOR: begin
        // A failed list read ends a stripe and frees its lane
        foreach (holders[h]) begin
          send_list_error(jobs[holders[h]].owner);
          wait_done(holders[h]);
          check(jobs[holders[h]].status == CL_STATUS_UNCORRECTABLE, $sformatf(
                "holder %0d completes UNCORRECTABLE", holders[h]));
          settle();
        end
        send_list_error(jobs[first].owner);
        wait_done(first);
        settle();
      end
      default: begin
        set_port_ready(queue, 1'b1);
        settle();
      end
    endcase
  endtask

  task automatic test_wrap(queue_e queue);
    queue_info_t info;
    int unsigned holders[$];
    int unsigned first;
    int unsigned dead;
    int unsigned second;
    int unsigned third;
    int unsigned reuses;

    info = queue_info(queue);
    hold_queue(queue, holders);

    // Three waiting jobs, the middle one aborted
    send_job(queue, first);
    send_job(queue, dead);
    send_job(queue, second);
    settle();
    if (port_queue(queue)) begin
      string message;
      message = $sformatf("holder's %s waits on the port", info.request);
      check(holder_waits(queue, holders[0]), message);
    end

    send_abort(dead);
    wait_done(dead);
    check(jobs[dead].status == CL_STATUS_ABORTED, "waiting job completes ABORTED");
    settle();
    check_quarantined(1, "aborted job's context quarantined");

    rotate(jobs[dead].context_index, reuses);
    send_job(queue, third);
    settle();

    release_queue(queue, holders, first);
    check_quarantined(0, "no context quarantined once the queue moved");

    // Requests of the port queues
    if (port_queue(queue)) begin
      foreach (jobs[tag]) begin
        if (tag inside {holders[0], first, second, third}) begin
          check(requests_sent(queue, tag) == 1, $sformatf("job %0d sent its %s", tag, info.item));
        end
      end
    end

    // Requests of the aborted job
    if (port_queue(queue)) begin
      check(requests_sent(queue, dead) == 0, $sformatf("aborted job sent no %s", info.item));
    end
    check_order(info.order, requests_given(queue), first, second, third);
  endtask

  // Completions wait for the ring. The aborted job's completion is its own,
  // so its context stays allocated until the completion is taken, and a
  // reuse after that is harmless.
  task automatic test_cpl();
    int unsigned holder;
    int unsigned first;
    int unsigned aborted;
    int unsigned second;
    int unsigned third;
    int unsigned reuses;

    @(negedge clk);
    cpl_ready = 1'b0;
    send_desc(CL_STEP_HARD, 1'b1, holder);
    send_desc(CL_STEP_HARD, 1'b1, first);
    send_desc(CL_STEP_HARD, 1'b0, aborted);
    settle();
    check(jobs[aborted].decodes == 1, "job sent its decode");
    send_abort(aborted);
    settle();
    send_desc(CL_STEP_HARD, 1'b1, second);
    settle();
    send_abort(aborted);
    settle();
    check(cpl_valid && (cpl.desc_tag == 16'(holder)), "holder's completion waits on the port");
    check(active_jobs == 7'd4, $sformatf(
          "contexts allocated while completions wait, %0d active", active_jobs));
    check_quarantined(0, "no context quarantined while completions wait");

    @(negedge clk);
    cpl_ready = 1'b1;
    wait_done(second);
    check(jobs[aborted].status == CL_STATUS_ABORTED, "aborted job completes ABORTED");
    rotate(jobs[aborted].context_index, reuses);
    check(reuses == Reuses, $sformatf("context of the aborted job reused %0d times", reuses));
    send_desc(CL_STEP_HARD, 1'b1, third);
    wait_done(third);
    settle();
    check_order("completions", completed, first, aborted, second);
    check(completed[0] == holder, "holder completes first");
  endtask

  // Every job aborted while its read waits keeps its context until the queue
  // moves, so descriptors are held back once every context is taken and the
  // sense queue never holds more than one entry per context
  task automatic test_sense_fill();
    int unsigned holder;
    int unsigned blocked;
    int unsigned aborted;
    int unsigned waited;
    bit          taken;

    @(negedge clk);
    sense_cmd_ready = 1'b0;
    send_desc(CL_STEP_RETRY, 1'b0, holder);
    aborted = 0;
    taken   = 1'b1;
    for (int unsigned n = 0; (n < CL_JOBS + 8) && taken; n++) begin
      offer_desc(CL_STEP_RETRY, 1'b0, Wait, blocked, taken);
      if (taken) begin
        send_abort(blocked);
        wait_done(blocked);
        aborted++;
      end
    end
    check(!taken, "descriptor held back");
    check(aborted == CL_JOBS - 1, $sformatf("%0d jobs aborted before that", aborted));
    check_quarantined(CL_JOBS - 1, "aborted jobs' contexts quarantined");
    check(active_jobs == 7'd1, $sformatf("%0d active", active_jobs));

    @(negedge clk);
    sense_cmd_ready = 1'b1;
    take_desc();
    waited = 0;
    while ((quarantined != '0) && (waited < Wait)) begin
      @(posedge clk);
      waited++;
    end
    settle();
    check_quarantined(0, "no context quarantined once the queue moved");
    check((jobs[holder].commands == 1) && (jobs[blocked].commands == 1),
          "held-back job and holder sent their reads");
    check(sensed.size() == 2, $sformatf("%0d reads sent", sensed.size()));
  endtask

  // Every job still open is aborted or its stripe failed, every sense comes
  // back, and the block ends idle
  task automatic drain();
    int unsigned open_tags[$];
    @(negedge clk);
    sense_cmd_ready = 1'b1;
    dec_req_ready = 1'b1;
    valley_req_ready = 1'b1;
    cpl_ready = 1'b1;
    settle();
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
      return_senses(tag);
    end
    settle();
    check(idle && (active_jobs == 0) && (quarantined == 0), $sformatf(
          "idle at the end, %0d active, %0d quarantined", active_jobs, quarantined));
  endtask

  // Reset is asserted on a falling edge and the offer is dropped with it
  task automatic enter_reset();
    @(negedge clk);
    rst_n = 1'b0;
    desc_valid = 1'b0;
    repeat (3) @(posedge clk);
  endtask

  // Releases reset with a descriptor offered in the same falling edge and
  // counts the cycles until it is taken, or until limit cycles have passed
  task automatic release_with_offer(int unsigned tag, int unsigned limit,
                                    output int unsigned waited, output bit taken);
    bit idle_early;
    @(negedge clk);
    rst_n = 1'b1;
    desc_valid = 1'b1;
    desc = make_desc(tag, jobs[tag].step, 1'b0);
    #4;
    waited = 0;
    idle_early = 1'b0;
    while (!desc_ready && (waited < limit)) begin
      idle_early |= idle;
      @(negedge clk);
      #4;
      waited++;
    end
    taken = desc_ready;
    check(!idle_early, $sformatf("idle low for the %0d cycles after the release", waited));
    if (taken) begin
      check(idle, $sformatf("idle in cycle %0d after the release", waited));
      @(negedge clk);
      desc_valid = 1'b0;
    end
  endtask

  task automatic check_started(int unsigned tag, string when);
    int unsigned waited;
    waited = 0;
    while ((jobs[tag].decodes == 0) && (waited < Wait)) begin
      @(posedge clk);
      waited++;
    end
    check(jobs[tag].decodes == 1, $sformatf("job %0d sent its decode %s", tag, when));
    check(active_jobs == 7'd1, $sformatf("%0d active %s", active_jobs, when));
  endtask

  // A descriptor is offered in the first cycle after each reset: once from
  // idle with a second reset cutting the fill short, and once with a job in
  // flight. Each offer must wait out the free list fill with idle low, and
  // must then be taken and start its job.
  task automatic test_reset_offer();
    int unsigned first;
    int unsigned second;
    int unsigned waited;
    bit          taken;

    first = new_job(CL_STEP_HARD);
    enter_reset();
    release_with_offer(first, CutCycles, waited, taken);
    check(!taken && (waited == CutCycles), $sformatf(
          "offer cut short by a reset taken %0b after %0d cycles", taken, waited));

    enter_reset();
    release_with_offer(first, Wait, waited, taken);
    check(taken && (waited == FillCycles), $sformatf(
          "offer after a reset in the fill taken %0b after %0d cycles", taken, waited));
    check_started(first, "after a reset during the fill");

    // The reset abandons the first job with its decode out
    second = new_job(CL_STEP_HARD);
    enter_reset();
    jobs.delete(first);
    release_with_offer(second, Wait, waited, taken);
    check(taken && (waited == FillCycles), $sformatf(
          "offer after a reset with a job out taken %0b after %0d cycles", taken, waited));
    check_started(second, "after a reset with a job in flight");
  endtask

  task automatic set_watchdog(int unsigned limit, output longint unsigned when);
    @(negedge clk);
    cfg.watchdog = 24'(limit);
    when = cycle;
  endtask

  // Timed-out jobs, each after more than the limit of whole units
  task automatic check_timeouts(int unsigned tags[$], longint unsigned opened[$],
                                int unsigned limit);
    foreach (tags[i]) begin
      wait_done(tags[i]);
      check(jobs[tags[i]].status == CL_STATUS_TIMEOUT, $sformatf(
            "job %0d completes TIMEOUT", tags[i]));
      check(done_cycle[tags[i]] - opened[i] > longint'(limit * UnitCycles), $sformatf(
            "job %0d times out after %0d cycles, limit %0d units",
            tags[i],
            done_cycle[tags[i]] - opened[i],
            limit
            ));
    end
  endtask

  // With the watchdog on from the start, each job times out once it has run
  // more than the limit, within one more unit
  task automatic watchdog_limit(int unsigned limit);
    int unsigned     tags   [$];
    longint unsigned opened [$];
    longint unsigned when;
    longint unsigned latest;

    set_watchdog(limit, when);
    for (int unsigned n = 0; n < AgeUnits; n++) begin
      int unsigned tag;
      send_desc(CL_STEP_HARD, 1'b0, tag);
      tags.push_back(tag);
      opened.push_back(cycle);
      repeat (UnitCycles / 2 + 3) @(posedge clk);
    end
    check_timeouts(tags, opened, limit);
    foreach (tags[i]) begin
      latest = opened[i] + longint'((limit + 1) * UnitCycles + CL_JOBS + AbortCycles);
      check(done_cycle[tags[i]] <= latest, $sformatf(
            "job %0d times out %0d cycles after it started, limit %0d units",
            tags[i],
            done_cycle[tags[i]] - opened[i],
            limit
            ));
    end
    set_watchdog(0, when);
  endtask

  // Jobs started one unit apart with the watchdog off, then the watchdog
  // turned on. Their ages then run from more than one unit past the limit to
  // more than two wraps of the age count, so every job is due. The first must
  // time out within one unit and the others back to back, because the aborts
  // run one at a time.
  task automatic watchdog_enable(int unsigned limit);
    int unsigned     tags    [$];
    longint unsigned opened  [$];
    longint unsigned finished[$];
    longint unsigned first;
    longint unsigned when;
    longint unsigned ready;
    longint unsigned widest;

    first = cycle;
    for (int unsigned n = 0; n < AgedJobs; n++) begin
      int unsigned tag;
      send_desc(CL_STEP_HARD, 1'b0, tag);
      tags.push_back(tag);
      opened.push_back(cycle);
      while (cycle < first + longint'((n + 1) * UnitCycles)) @(posedge clk);
    end
    repeat ((limit + 1) * UnitCycles) @(posedge clk);

    set_watchdog(limit, when);
    check_timeouts(tags, opened, limit);
    foreach (tags[i]) finished.push_back(done_cycle[tags[i]]);
    finished.sort();
    ready  = when + UnitCycles;
    widest = 0;
    foreach (finished[i]) begin
      longint unsigned start;
      longint unsigned gap;
      start = (i == 0 || finished[i-1] < ready) ? ready : finished[i-1];
      gap   = finished[i] - ((i == 0) ? when : finished[i-1]);
      if (gap > widest) widest = gap;
      check(finished[i] <= start + AbortCycles, $sformatf(
            "timeout %0d of %0d at %0d cycles after the watchdog came on, limit %0d units",
            i + 1,
            finished.size(),
            finished[i] - when,
            limit
            ));
    end
    $display(
        "tb_sched: limit %0d, %0d jobs timed out, the last %0d cycles after the watchdog came on, at most %0d cycles after the one before",
        limit, finished.size(), finished[finished.size()-1] - when, widest);
    set_watchdog(0, when);
  endtask

  task automatic test_watchdog_age();
    watchdog_limit(MaxLimit);
    for (int unsigned limit = 1; limit <= MaxLimit; limit++) watchdog_enable(limit);
  endtask

  // Descriptors offered back to back, each new one on the falling edge after
  // the handshake of the one before, and the cycles until the last is taken
  task automatic stream_desc(cl_step_e step, int unsigned count, output int unsigned cycles);
    int unsigned sent;
    int unsigned tag;
    bit          took;
    @(negedge clk);
    tag = new_job(step);
    desc_valid = 1'b1;
    desc = make_desc(tag, step, 1'b0);
    sent = 0;
    cycles = 0;
    while ((sent < count) && (cycles < Wait)) begin
      #4;
      cycles++;
      took = desc_ready;
      if (took) sent++;
      @(negedge clk);
      if (took && (sent < count)) begin
        tag  = new_job(step);
        desc = make_desc(tag, step, 1'b0);
      end
    end
    desc_valid = 1'b0;
  endtask

  // Descriptors are fetched one a cycle while nothing else needs the event
  // pick. With the side outputs full a fetched descriptor waits in the
  // holding register, counts as active, keeps the next one out and is
  // aborted by its tag before it starts.
  task automatic test_desc_hold();
    int unsigned holder;
    int unsigned cycles;
    int unsigned held;
    int unsigned next;
    bit          taken;
    cl_jobref_t  stale;

    @(negedge clk);
    dec_req_ready = 1'b0;
    send_desc(CL_STEP_HARD, 1'b0, holder);
    settle();
    stream_desc(CL_STEP_HARD, 8, cycles);
    check(cycles == 8, $sformatf("8 descriptors fetched in %0d cycles", cycles));
    settle();
    check(active_jobs == 7'd9, $sformatf("%0d active after the stream", active_jobs));
    @(negedge clk);
    dec_req_ready = 1'b1;
    settle();

    // Three dropped events fill the log output past its side room
    @(negedge clk);
    log_ready = 1'b0;
    stale = '{job: cl_job_t'(CL_JOBS - 1), gen: '1};
    for (int unsigned n = 0; n < 3; n++) send_sense_done(stale, CL_ROLE_READ);
    settle();
    check(log_valid, "dropped events logged");

    offer_desc(CL_STEP_HARD, 1'b0, 2, held, taken);
    check(taken, "descriptor fetched while the side outputs are full");
    offer_desc(CL_STEP_HARD, 1'b0, 20, next, taken);
    check(!taken, "next descriptor kept out while one is held");
    check(active_jobs == 7'd10, $sformatf("%0d active with one held", active_jobs));
    check(jobs[held].decodes == 0, "held descriptor not started");
    send_abort(held);
    settle();

    @(negedge clk);
    log_ready = 1'b1;
    take_desc();
    wait_done(held);
    check(jobs[held].status == CL_STATUS_ABORTED, $sformatf(
          "held job completes ABORTED, status %0d", jobs[held].status));
    check(jobs[held].decodes == 0, "held job sent no decode");
    settle();
    check(jobs[next].decodes == 1, "next job sent its decode");
  endtask

  // cl_sense is full while the channel stalls. A job aborted with its read
  // still offered completes with the port blocked, and so does a later abort.
  // The read goes out once the port moves, counts as issued, and its
  // withdrawn result frees the context.
  task automatic test_sense_abort();
    int unsigned shown;
    int unsigned queued;
    int unsigned third;

    @(negedge clk);
    sense_cmd_ready = 1'b0;
    send_desc(CL_STEP_RETRY, 1'b0, shown);
    send_desc(CL_STEP_RETRY, 1'b0, queued);
    send_desc(CL_STEP_RETRY, 1'b0, third);
    settle();
    check(holder_waits(QUEUE_SENSE, shown), "first job's read waits on the port");

    repeat (500) @(posedge clk);
    send_abort(shown);
    wait_done(shown);
    check(jobs[shown].status == CL_STATUS_ABORTED, "job with its read offered completes ABORTED");
    check(holder_waits(QUEUE_SENSE, shown), "its read stays offered");
    repeat (200) @(posedge clk);
    send_abort(queued);
    wait_done(queued);
    check(jobs[queued].status == CL_STATUS_ABORTED, "queued job completes ABORTED");
    settle();
    check_quarantined(2, "both aborted contexts kept while the port is blocked");
    check(holder_waits(QUEUE_SENSE, shown), "read still offered");
    report_aborts("port blocked");

    @(negedge clk);
    sense_cmd_ready = 1'b1;
    settle();
    check(jobs[shown].commands == 1, "aborted job's read sent once the port moved");
    check_quarantined(1, "offered read outstanding");
    send_withdrawn(shown, '0);
    settle();
    check_quarantined(0, "withdrawn result frees the context");
    check(jobs[queued].commands == 0, "queued job sent no read");
    check(jobs[third].commands == 1, "third job sent its read");
  endtask

  // The watchdog with the port blocked: once the job with its read offered is
  // aborted, the other one times out within a unit of the watchdog coming on
  task automatic test_sense_timeout();
    int unsigned     shown;
    int unsigned     waiting;
    longint unsigned when;
    bit              logged_timeout;

    @(negedge clk);
    sense_cmd_ready = 1'b0;
    send_desc(CL_STEP_RETRY, 1'b0, shown);
    send_desc(CL_STEP_RETRY, 1'b0, waiting);
    settle();
    check(holder_waits(QUEUE_SENSE, shown), "first job's read waits on the port");
    send_abort(shown);
    wait_done(shown);
    check(jobs[shown].status == CL_STATUS_ABORTED, "job with its read offered completes ABORTED");

    repeat (2 * UnitCycles) @(posedge clk);
    logged.delete();
    set_watchdog(1, when);
    wait_done(waiting);
    check(jobs[waiting].status == CL_STATUS_TIMEOUT, "waiting job completes TIMEOUT");
    check(done_cycle[waiting] - when <= longint'(UnitCycles + CL_JOBS + AbortCycles), $sformatf(
          "timeout %0d cycles after the watchdog came on", done_cycle[waiting] - when));
    logged_timeout = 1'b0;
    foreach (logged[i]) begin
      if ((logged[i].code == CL_LOG_TIMEOUT) && (logged[i].job == jobs[waiting].context_index)) begin
        logged_timeout = 1'b1;
      end
    end
    check(logged_timeout, "timeout logged");
    check(holder_waits(QUEUE_SENSE, shown), "aborted job's read still offered");
    set_watchdog(0, when);
    report_aborts("port blocked, watchdog");

    @(negedge clk);
    sense_cmd_ready = 1'b1;
    settle();
    check(jobs[shown].commands == 1, "aborted job's read sent once the port moved");
    send_withdrawn(shown, '0);
    settle();
    check_quarantined(0, "withdrawn result frees the context");
  endtask

  // Every context taken by a job waiting on the blocked port, the one whose
  // read is offered aborted first. Every abort completes behind it, and
  // descriptors are held back until the port moves.
  task automatic test_sense_abort_all();
    int unsigned tags    [$];
    int unsigned blocked;
    int unsigned waited;
    bit          taken;

    @(negedge clk);
    sense_cmd_ready = 1'b0;
    for (int unsigned n = 0; n < CL_JOBS; n++) begin
      int unsigned tag;
      send_desc(CL_STEP_RETRY, 1'b0, tag);
      tags.push_back(tag);
    end
    settle();
    check(holder_waits(QUEUE_SENSE, tags[0]), "first job's read waits on the port");
    foreach (tags[i]) begin
      send_abort(tags[i]);
      wait_done(tags[i]);
      check(jobs[tags[i]].status == CL_STATUS_ABORTED, $sformatf(
            "job %0d completes ABORTED", tags[i]));
    end
    settle();
    check_quarantined(CL_JOBS, "every aborted context kept");
    check(active_jobs == 7'd0, $sformatf("%0d active", active_jobs));
    offer_desc(CL_STEP_RETRY, 1'b0, 100, blocked, taken);
    check(!taken, "descriptor held back");
    report_aborts("port blocked, every context aborted");

    @(negedge clk);
    sense_cmd_ready = 1'b1;
    take_desc();
    waited = 0;
    while ((quarantined > 1) && (waited < Wait)) begin
      @(posedge clk);
      waited++;
    end
    settle();
    check_quarantined(1, "the first job's read outstanding once the queue moved");
    check(jobs[tags[0]].commands == 1, "first job's read sent once the port moved");
    send_withdrawn(tags[0], '0);
    settle();
    check_quarantined(0, "no context quarantined once the port moved");
    check(sensed.size() == 2, $sformatf("%0d reads sent", sensed.size()));
  endtask

  string test;

  initial begin
    if (!$value$plusargs("test=%s", test)) test = "soft_wrap";
    next_tag = 1;
    cfg = '0;
    cfg.enable = 1'b1;
    desc_valid = 1'b0;
    desc = '0;
    cpl_ready = 1'b1;
    sense_cmd_ready = 1'b1;
    dec_req_ready = 1'b1;
    valley_req_ready = 1'b1;
    sense_done_valid = 1'b0;
    sense_done = '0;
    abort_req_valid = 1'b0;
    abort_req_tag = '0;
    xor_evt_valid = 1'b0;
    xor_evt = '0;
    log_ready = 1'b1;
    reset_dut(4);
    while (!idle) @(posedge clk);

    case (test)
      "soft_wrap": test_wrap(QUEUE_SOFT);
      "xor_wrap": test_wrap(QUEUE_XOR);
      "sense_wrap": test_wrap(QUEUE_SENSE);
      "decode_wrap": test_wrap(QUEUE_DECODE);
      "valley_wrap": test_wrap(QUEUE_VALLEY);
      "cpl_wrap": test_cpl();
      "sense_fill": test_sense_fill();
      "reset_offer": test_reset_offer();
      "watchdog_age": test_watchdog_age();
      "desc_hold": test_desc_hold();
      "sense_abort": test_sense_abort();
      "sense_timeout": test_sense_timeout();
      "sense_abort_all": test_sense_abort_all();
      default: $fatal(1, "unknown test %s", test);
    endcase
    drain();

    $display("tb_sched: test %s, %0d passed, %0d failed", test, passed, failed);
    if (failed != 0) $fatal(1, "FAIL");
    $finish;
  end

  initial begin
    #(CycleLimit * 10);
    $fatal(1, "time-out");
  end

endmodule
