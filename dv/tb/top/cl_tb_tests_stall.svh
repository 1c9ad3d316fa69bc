// Long sense port stalls meeting aborts and watchdog expiries, included in the module body

  // Bounds and sizes
  localparam int StallAbortCycles = 2000;
  localparam int StallObserveSlack = 400;
  localparam int StallGroupJobs = 64;
  localparam int StallFollowUps = 3;
  // Engine time of one decode: the iteration budget, and the start, check sweep and output
  // pass around the iterations
  localparam int StallIterationCycles = 350;
  localparam int StallDecodeCycles = 1000;
  localparam int StallFetchLimit = 20_000;
  // An episode's budget covers its drain and its longest hold, 2,000 cycles for each job
  localparam int StallEpisodeBudget = 300_000;
  localparam int StallAbortRefusedBit = 5;

  // Episode kinds
  localparam int StallAborts = 0;
  localparam int StallWatchdog = 1;
  localparam int StallBoth = 2;
  localparam int StallGroup = 3;

  // Port state
  bit stall_run;
  int stall_threads;
  bit stall_low;
  longint unsigned stall_low_from;
  int stall_shown_job;
  int stall_watchdog;
  longint unsigned stall_watchdog_at;

  // Descriptor positions and completion entries as the ports showed them. Completion n of
  // the run sits in ring entry n mod 64, seen in CPL_TAIL at stall_seen_at[n].
  int stall_ring[128];
  int stall_head_seen;
  int stall_tail_seen;
  int stall_observed;
  int stall_peeked;
  int stall_checked;
  longint unsigned stall_seen_at[int];
  logic [31:0] stall_word0[int];
  longint unsigned stall_tail_read_at;

  // Jobs of the test by index: open until their completion is seen
  int stall_open[$];
  int stall_episode_jobs[$];
  int stall_owner[longint unsigned];
  int stall_port_ctx[int];
  longint unsigned stall_fetched_at[int];
  longint unsigned stall_done_at[int];
  int stall_done_ctx[int];
  bit stall_abort_hit[int];
  bit stall_expire_hit[int];
  bit stall_grouped[int];
  longint unsigned stall_expiry_due[int];

  // Jobs of a tag, and completions of the tag seen. A tag is shared only by jobs that hold
  // their contexts at the same time, so a tag and a context name one job.
  int stall_tag_members[int][$];
  int stall_tag_seen[int];
  longint unsigned stall_key_done[int];
  longint unsigned stall_key_shown[int];

  // Marks whose completion is bounded
  int stall_marked[$];
  longint unsigned stall_mark_at[int];
  longint unsigned stall_deadline[int];
  int stall_mark_open[int];
  string stall_mark_kind[int];
  bit stall_resolved[int];

  // Tallies
  int stall_port_stalls;
  int stall_aborts_written;
  int stall_bounds_checked;
  int stall_expiries_bounded;
  int stall_quarantine_checks;
  longint unsigned stall_worst_latency;

  function automatic bit stall_is_open(int index);
    return !stall_done_at.exists(index);
  endfunction

  // Senses a job issues in the model's run, up to a stop when it is known
  function automatic int stall_model_senses(tb_job job);
    return job.race ? job.alt_result[RES_SENSES] : job.result[RES_SENSES];
  endfunction

  // The job needs a sense the port has not taken, so with the port low its outcome cannot
  // be decided. Jobs with a failing sense are left out, because a failure may end the senses
  // of a step that were requested together.
  function automatic bit stall_port_bound(tb_job job);
    return stall_fetched_at.exists(job.index) && job.senses_seen < stall_model_senses(job) &&
        job.sense_fail_mask == 0 && job.stage_error_mask == 0;
  endfunction

  function automatic int stall_key(logic [15:0] tag, int ctx);
    return (int'(tag) << 6) | ctx;
  endfunction

  function automatic nand_addr_t stall_request_address(cl_sense_req_t req);
    nand_addr_t address;
    address.die = req.die;
    address.block = req.block;
    address.page = req.page;
    address.page_type = req.page_type;
    address.codeword = req.codeword;
    return address;
  endfunction

  // A completion of a shared tag seen before its job showed a request is given to one of
  // the jobs of the tag that had shown none. When that job shows a request of another
  // context, the completion moves to another such job.
  function automatic void stall_move_completion(int index, int ctx);
    if (!stall_done_at.exists(index) || stall_done_ctx[index] == ctx) return;
    foreach (stall_open[i]) begin
      int other;
      other = stall_open[i];
      if (other == index || jobs[other].tag != jobs[index].tag || stall_port_ctx[other] >= 0) continue;
      stall_done_at[other] = stall_done_at[index];
      stall_done_ctx[other] = stall_done_ctx[index];
      stall_open.delete(i);
      stall_done_at.delete(index);
      stall_done_ctx.delete(index);
      stall_open.push_back(index);
      return;
    end
  endfunction

  // First cycle a request is shown on the port
  function automatic void stall_note_shown(cl_sense_req_t req);
    longint unsigned address;
    int index;
    int key;
    address = addr_key(stall_request_address(req));
    stall_shown_job = -1;
    if (!stall_owner.exists(address)) return;
    index = stall_owner[address];
    stall_shown_job = index;
    if (stall_port_ctx[index] < 0) begin
      stall_port_ctx[index] = int'(req.tag.job);
      stall_move_completion(index, int'(req.tag.job));
    end
    key = stall_key(jobs[index].tag, int'(req.tag.job));
    stall_key_shown[key] = cycle;
    if (stall_key_done.exists(key))
      tb_fail($sformatf(
              "%s: sense request tag %h shown at cycle %0d, after its completion was seen at cycle %0d",
              jobs[index].describe(),
              req.tag,
              cycle,
              stall_key_done[key]
              ));
  endfunction

  task automatic stall_port_monitor();
    /* verilator no_inline_task */
    bit waiting;
    waiting = 1'b0;
    while (stall_run) begin
      @(posedge clk);
      if (stall_low && sense_req_ready)
        tb_fail("sense_req_ready_i high while the test holds the port low");
      if (sense_req_valid && !waiting) stall_note_shown(sense_req);
      waiting = sense_req_valid && !sense_req_ready;
      if (!waiting) stall_shown_job = -1;
    end
    stall_threads--;
  endtask

  function automatic void stall_note_fetch(int index, longint unsigned at);
    stall_fetched_at[index] = at;
    if (stall_watchdog == 0) return;
    stall_expire_hit[index] = 1'b1;
    stall_expiry_due[index] = at + longint'((stall_watchdog + 1) * WatchdogUnit) + 64;
    if (stall_expiry_due[index] < stall_watchdog_at + WatchdogUnit + 64)
      stall_expiry_due[index] = stall_watchdog_at + WatchdogUnit + 64;
  endfunction

  // Completion entry to job: by tag, and among jobs that share a tag by the context their
  // shown requests carried, else one that showed none
  function automatic void stall_match_completion(int serial, logic [31:0] word0);
    int pick;
    int first;
    int index;
    int key;
    pick  = -1;
    first = -1;
    foreach (stall_open[i]) begin
      tb_job job;
      job = jobs[stall_open[i]];
      if (job.tag != word0[15:0]) continue;
      if (first < 0) first = i;
      if (stall_port_ctx[job.index] == int'(word0[21:16])) begin
        pick = i;
        break;
      end
      if (pick < 0 && stall_port_ctx[job.index] < 0) pick = i;
    end
    if (pick < 0) pick = first;
    stall_word0[serial] = word0;
    key = stall_key(word0[15:0], int'(word0[21:16]));
    if (!stall_key_done.exists(key)) stall_key_done[key] = stall_seen_at[serial];
    if (stall_key_shown.exists(key) && stall_key_shown[key] > stall_seen_at[serial])
      tb_fail($sformatf(
              "completion of tag 0x%04h context %0d seen at cycle %0d, after a request of the job was first shown at cycle %0d",
              word0[15:0],
              word0[21:16],
              stall_seen_at[serial],
              stall_key_shown[key]
              ));
    stall_tag_seen[int'(word0[15:0])]++;
    if (pick < 0) return;
    index = stall_open[pick];
    stall_open.delete(pick);
    stall_done_at[index] = stall_seen_at[serial];
    stall_done_ctx[index] = int'(word0[21:16]);
  endfunction

  // Job counts, and the context of a completed job whose request still waits on the port
  task automatic stall_check_status();
    /* verilator no_inline_task */
    logic [31:0] value;
    int shown;
    bit held;
    shown = stall_shown_job;
    held  = stall_low && shown >= 0 && stall_done_at.exists(shown);
    reg_read(CL_REG_STATUS, value);
    void'(tb_check(
        int'(value[6:0]) + int'(value[14:8]) <= int'(CL_JOBS),
        $sformatf(
            "STATUS: %0d active and %0d quarantined", value[6:0], value[14:8])
    ));
    if (held && stall_low && stall_shown_job == shown) begin
      stall_quarantine_checks++;
      void'(tb_check(value[14:8] != 0, $sformatf(
                     "STATUS shows no context quarantined while the request of %s waits on the port after its completion",
                     jobs[shown].describe())));
    end
  endtask

  // Ring pointers, polled so that every cycle taken from them is an upper bound
  task automatic stall_observer();
    /* verilator no_inline_task */
    int loops;
    loops = 0;
    while (stall_run) begin
      logic [31:0] value;
      longint unsigned seen_at;
      int peeks;

      reg_read(CL_REG_CPL_TAIL, value);
      seen_at = cycle;
      note_tail(int'(value[6:0]));
      while (stall_tail_seen != int'(value[6:0])) begin
        stall_seen_at[stall_observed] = seen_at;
        stall_observed++;
        stall_tail_seen = (stall_tail_seen + 1) & 127;
      end
      stall_tail_read_at = seen_at;

      // Word 0 of a few new entries a round, so the tail is read again soon
      peeks = 0;
      while (stall_peeked < stall_observed && peeks < 4) begin
        reg_read(CL_REG_CPL_RING + 16'(32 * (stall_peeked % RING_ENTRIES)), value);
        stall_match_completion(stall_peeked, value);
        stall_peeked++;
        peeks++;
      end

      reg_read(CL_REG_DESC_HEAD, value);
      while (stall_head_seen != int'(value[6:0])) begin
        stall_note_fetch(stall_ring[stall_head_seen], cycle);
        stall_head_seen = (stall_head_seen + 1) & 127;
      end

      if (loops % 4 == 0) stall_check_status();
      loops++;
      repeat (16) @(posedge clk);
    end
    stall_threads--;
  endtask

  function automatic bit stall_context_shown(logic [31:0] word0);
    return sense_req_valid && int'(sense_req.tag.job) == int'(word0[21:16]);
  endfunction

  // An undecided job that was marked must stop with the status of a mark it met
  function automatic void stall_check_stop(tb_job job, logic [31:0] word0);
    int status;
    bit aborted;
    bit expired;
    if (!stall_deadline.exists(job.index)) return;
    status  = int'(word0[26:24]);
    aborted = stall_abort_hit.exists(job.index);
    expired = stall_expire_hit.exists(job.index);
    if (aborted && !expired)
      void'(tb_check_eq(status, CL_STATUS_ABORTED, {job.describe(), " marked undecided by an abort: status"}));
    else if (expired && !aborted)
      void'(tb_check_eq(status, CL_STATUS_TIMEOUT, {job.describe(), " marked undecided by an expiry: status"}));
    else
      void'(tb_check(status == int'(CL_STATUS_ABORTED) || status == int'(CL_STATUS_TIMEOUT), $sformatf(
                     "%s marked undecided by an abort and an expiry completed %s", job.describe(),
                     status_name(status))));
  endfunction

  // Job of a completion entry for the scoreboard: the live job of the tag, or among jobs
  // that share it the one whose requests carried the context. An entry of a shared tag
  // that none of them showed waits until every job of the tag has completed, because a
  // job whose abort is still to come may yet show a request of its own context.
  function automatic int stall_entry_job(logic [31:0] word0, output bit ready);
    int live[$];
    int tag;
    tag = int'(word0[15:0]);
    ready = 1'b1;
    if (!stall_tag_members.exists(tag)) return -1;
    foreach (stall_tag_members[tag][i]) begin
      int index;
      index = stall_tag_members[tag][i];
      if (jobs[index].completed) continue;
      if (jobs[index].ctx_index == int'(word0[21:16])) return index;
      live.push_back(index);
    end
    if (live.size() <= 1) return (live.size() == 0) ? -1 : live[0];
    if (stall_tag_seen[tag] < stall_tag_members[tag].size()) begin
      ready = 1'b0;
      return -1;
    end
    foreach (live[i]) begin
      int shown;
      shown = stall_port_ctx[live[i]];
      if (jobs[live[i]].ctx_index < 0 && (shown < 0 || shown == int'(word0[21:16]))) return live[i];
    end
    return live[0];
  endfunction

  // Completion reader. An entry whose context still shows a request on the port waits until
  // the request is taken, because the scoreboard ties a taken request to a job only while
  // the job is live. Entries are handed back in ring order.
  task automatic stall_checker();
    /* verilator no_inline_task */
    while (stall_run || stall_checked < stall_peeked) begin
      logic [31:0] words[8];
      int index;
      bit ready;
      if (stall_checked >= stall_peeked) begin
        repeat (8) @(posedge clk);
        continue;
      end
      if (stall_context_shown(stall_word0[stall_checked])) begin
        while (stall_context_shown(stall_word0[stall_checked])) @(posedge clk);
        repeat (2) @(posedge clk);
      end
      /* verilator unroll_disable */
      for (int w = 0; w < 8; w++)
        reg_read(CL_REG_CPL_RING + 16'(32 * (stall_checked % RING_ENTRIES) + 4 * w), words[w]);
      void'(tb_check_eq(words[0], stall_word0[stall_checked], $sformatf(
                        "completion entry %0d word 0 read again before CPL_HEAD passed it",
                        stall_checked % RING_ENTRIES)));
      index = stall_entry_job(stall_word0[stall_checked], ready);
      while (!ready) begin
        repeat (8) @(posedge clk);
        index = stall_entry_job(stall_word0[stall_checked], ready);
      end
      if (index >= 0) live_by_tag[int'(jobs[index].tag)] = index;
      check_completion(words);
      if (index >= 0) stall_check_stop(jobs[index], words[0]);
      stall_checked++;
      cpl_head = (cpl_head + 1) & 127;
      reg_write(CL_REG_CPL_HEAD, 32'(cpl_head));
    end
    stall_threads--;
  endtask

  task automatic stall_start();
    /* verilator no_inline_task */
    foreach (stall_ring[i]) stall_ring[i] = -1;
    stall_low = 1'b0;
    stall_shown_job = -1;
    stall_watchdog = 0;
    stall_watchdog_at = 0;
    stall_head_seen = 0;
    stall_tail_seen = 0;
    stall_observed = 0;
    stall_peeked = 0;
    stall_checked = 0;
    stall_tail_read_at = 0;
    stall_port_stalls = 0;
    stall_aborts_written = 0;
    stall_bounds_checked = 0;
    stall_expiries_bounded = 0;
    stall_quarantine_checks = 0;
    stall_worst_latency = 0;
    stall_run = 1'b1;
    stall_threads = 3;
    fork
      stall_port_monitor();
      stall_observer();
      stall_checker();
    join_none
  endtask

  task automatic stall_stop();
    /* verilator no_inline_task */
    stall_run = 1'b0;
    wait (stall_threads == 0);
  endtask

  // Bounded mark: the completion must be seen within 2,000 cycles for every job still open
  // at the mark, its own included, because aborts are carried out one at a time in an order
  // the ports do not show
  function automatic void stall_mark(int index, longint unsigned at, string kind);
    longint unsigned deadline;
    int open;
    if (stall_done_at.exists(index)) return;
    if (stall_deadline.exists(index) && stall_resolved[index]) return;
    open = stall_open.size();
    foreach (stall_episode_jobs[i])
      if (stall_done_at.exists(stall_episode_jobs[i]) && stall_done_at[stall_episode_jobs[i]] > at) open++;
    deadline = at + longint'(StallAbortCycles) * longint'(open) + StallObserveSlack;
    if (stall_deadline.exists(index) && stall_deadline[index] <= deadline) return;
    if (!stall_deadline.exists(index)) stall_marked.push_back(index);
    stall_mark_at[index] = at;
    stall_deadline[index] = deadline;
    stall_mark_open[index] = open;
    stall_mark_kind[index] = kind;
    stall_resolved[index] = 1'b0;
  endfunction

  function automatic void stall_resolve();
    foreach (stall_marked[i]) begin
      int index;
      index = stall_marked[i];
      if (stall_resolved[index]) continue;
      if (stall_done_at.exists(index)) begin
        stall_resolved[index] = 1'b1;
        stall_bounds_checked++;
        if (stall_done_at[index] > stall_mark_at[index] &&
            stall_done_at[index] - stall_mark_at[index] > stall_worst_latency)
          stall_worst_latency = stall_done_at[index] - stall_mark_at[index];
        void'(tb_check(
            stall_done_at[index] <= stall_deadline[index],
            $sformatf(
                "%s: %s at cycle %0d with the port low since cycle %0d, completion seen at cycle %0d, after the bound %0d (%0d jobs open)",
                jobs[index].describe(),
                stall_mark_kind[index],
                stall_mark_at[index],
                stall_low_from,
                stall_done_at[index],
                stall_deadline[index],
                stall_mark_open[index])
        ));
      end else if (stall_tail_read_at > stall_deadline[index] && stall_peeked == stall_observed) begin
        stall_resolved[index] = 1'b1;
        stall_bounds_checked++;
        tb_fail($sformatf(
                "%s: %s at cycle %0d with the port low since cycle %0d, no completion by the bound %0d (%0d jobs open)",
                jobs[index].describe(),
                stall_mark_kind[index],
                stall_mark_at[index],
                stall_low_from,
                stall_deadline[index],
                stall_mark_open[index]
                ));
      end
    end
  endfunction

  // Expiries come due: a job still held by the port at its latest expiry cycle is marked
  function automatic void stall_check_expiries();
    foreach (stall_open[i]) begin
      int index;
      index = stall_open[i];
      if (!stall_expiry_due.exists(index) || cycle < stall_expiry_due[index]) continue;
      if (stall_low && stall_low_from <= stall_expiry_due[index] && !stall_grouped.exists(index) &&
          stall_port_bound(jobs[index])) begin
        stall_mark(index, stall_expiry_due[index], "watchdog expiry");
        stall_expiries_bounded++;
      end
      stall_expiry_due.delete(index);
    end
  endfunction

  function automatic int stall_unresolved();
    int count;
    count = 0;
    foreach (stall_marked[i]) if (!stall_resolved[stall_marked[i]]) count++;
    foreach (stall_open[i]) if (stall_expiry_due.exists(stall_open[i])) count++;
    return count;
  endfunction

  // Pop the error log into the counts that check_counters compares
  task automatic stall_drain_log(string when);
    /* verilator no_inline_task */
    logic [31:0] value;
    int held;
    reg_read(CL_REG_ERRLOG_COUNT, value);
    void'(tb_check_eq(value[31], 0, {"ERRLOG_COUNT overflow ", when}));
    held = int'(value[6:0]);
    /* verilator unroll_disable */
    for (int i = 0; i < held; i++) begin
      reg_read(CL_REG_ERRLOG_DATA, value);
      if (!tb_check(value[31], $sformatf("ERRLOG_DATA 0x%08h not valid %s", value, when))) break;
      log_popped[value[3:0]]++;
    end
  endtask

  task automatic stall_port_low();
    /* verilator no_inline_task */
    u_sense.req_ready_pct = 0;
    // The model's ready is registered, so it is low from the second edge
    repeat (2) @(posedge clk);
    stall_low = 1'b1;
    stall_low_from = cycle;
    stall_port_stalls++;
  endtask

  task automatic stall_port_open();
    /* verilator no_inline_task */
    stall_low = 1'b0;
    u_sense.req_ready_pct = rng.range(30, 100);
  endtask

  task automatic stall_set_watchdog(int units);
    /* verilator no_inline_task */
    reg_write(CL_REG_WATCHDOG, 32'(units));
    stall_watchdog = units;
    stall_watchdog_at = cycle;
    if (units == 0) begin
      stall_expiry_due.delete();
      return;
    end
    foreach (stall_open[i]) begin
      stall_expire_hit[stall_open[i]] = 1'b1;
      if (stall_fetched_at.exists(stall_open[i]))
        stall_note_fetch(stall_open[i], stall_fetched_at[stall_open[i]]);
    end
  endtask

  // An ABORT write, refused only while an earlier one waits. Jobs of the tag held by the
  // port, and seen fetched before the write, are marked.
  task automatic stall_abort(logic [15:0] tag);
    /* verilator no_inline_task */
    logic [31:0] value;
    longint unsigned start;
    longint unsigned written;
    int marks[$];
    start = cycle;
    foreach (stall_open[i]) begin
      tb_job job;
      job = jobs[stall_open[i]];
      if (job.tag != tag) continue;
      stall_abort_hit[job.index] = 1'b1;
      if (stall_low && !stall_grouped.exists(job.index) && stall_port_bound(job) &&
          stall_fetched_at[job.index] < start)
        marks.push_back(job.index);
    end
    tb_note($sformatf("abort of tag 0x%04h, %0d jobs held by the port", tag, marks.size()));
    reg_write(REG_ABORT, 32'(tag));
    written = cycle;
    stall_aborts_written++;
    reg_read(CL_REG_REG_ERROR, value);
    if (!tb_check(!value[StallAbortRefusedBit], $sformatf(
                  "ABORT write of tag 0x%04h refused (REG_ERROR 0x%08h)", tag, value))) begin
      refused_writes++;
      reg_write(CL_REG_REG_ERROR, 32'h1 << StallAbortRefusedBit);
      return;
    end
    foreach (marks[i]) stall_mark(marks[i], written + 2, $sformatf("abort of tag 0x%04h", tag));
  endtask

  task automatic stall_launch(tb_job job, bit episode);
    /* verilator no_inline_task */
    while (live_count >= int'(CL_JOBS)) @(posedge clk);
    stall_ring[desc_tail] = job.index;
    stall_port_ctx[job.index] = -1;
    stall_owner[addr_key(job.address)] = job.index;
    foreach (job.members[m]) stall_owner[addr_key(job.members[m])] = job.index;
    if (stall_watchdog != 0) stall_expire_hit[job.index] = 1'b1;
    stall_open.push_back(job.index);
    stall_tag_members[int'(job.tag)].push_back(job.index);
    if (!stall_tag_seen.exists(int'(job.tag))) stall_tag_seen[int'(job.tag)] = 0;
    if (episode) stall_episode_jobs.push_back(job.index);
    launch(job);
  endtask

  // A job that any abort or expiry may stop, checked against the model's whole run otherwise
  function automatic void stall_may_stop(tb_job job);
    job.race = 1'b1;
    job.race_loose = 1'b1;
    job.race_any_stop = 1'b1;
    expect_stop(job, CL_STATUS_ABORTED, ABORT_AT_DECODE, 0);
  endfunction

  function automatic void stall_add_fault(tb_job job, bit retry_first);
    case (rng.range(0, 4))
      0: add_sense_fault(job, rng.range(0, 2), sense_fault_e'(rng.range(int'(SENSE_FAIL_FIRST), int'(SENSE_LONG))));
      1: job.stage_error_mask[rng.range(0, 2)] = 1'b1;
      2: job.load_error_mask[rng.range(0, 2)] = 1'b1;
      3: job.out_write_error = 1'b1;
      default: begin
        if (retry_first) add_sense_fault(job, 0, SENSE_WITHHOLD);
        else job.words[0][22+rng.range(0, 9)] = 1'b1;
      end
    endcase
  endfunction

  // One job of the mix. A port-bound job opens with a retry read and carries no fault.
  task automatic stall_new_job(output tb_job job, input bit port_bound);
    /* verilator no_inline_task */
    int pick;
    int mask;
    pick = port_bound ? 0 : rng.range(0, 99);
    if (pick < 30) begin
      mask = MaskRetry | (rng.chance(40) ? (rng.range(1, 7) << STEP_VALLEY) : 0);
      new_job(job, mask, (!port_bound && rng.chance(8)) ? CW_ERASED : CW_NORMAL, 1'b1);
    end else if (pick < 45) begin
      mask = (rng.range(1, 7) << STEP_VALLEY) | (rng.chance(50) ? MaskHard : 0) | (rng.chance(30) ? MaskRetry : 0);
      if (rng.chance(60)) new_stressed_job(job, mask, CW_NORMAL, real'(rng.range(120, 300)), 0.0);
      else new_stressed_job(job, mask, CW_NORMAL, real'(rng.range(0, 100)), real'(rng.range(500, 750)));
    end else if (pick < 55 && CL_XOR_EN) begin
      xor_job(job, rng.chance(50) ? MaskXor : (MaskHard | MaskXor), 1'b1, rng.range(1, 5));
    end else begin
      random_job(job, 20);
    end
    if (pick < 45 && !port_bound && rng.chance(15)) stall_add_fault(job, pick < 30);
    stall_may_stop(job);
  endtask

  // Abort target: the job on the port, a job held by the port, any open job, or none
  function automatic int stall_pick_target(bit prefer_shown);
    int bound[$];
    int open[$];
    int roll;
    roll = rng.range(0, 99);
    if ((prefer_shown || roll < 25) && stall_shown_job >= 0 && stall_is_open(stall_shown_job) &&
        !stall_grouped.exists(stall_shown_job))
      return stall_shown_job;
    foreach (stall_episode_jobs[i]) begin
      int index;
      index = stall_episode_jobs[i];
      if (!stall_is_open(index)) continue;
      open.push_back(index);
      if (stall_port_bound(jobs[index])) bound.push_back(index);
    end
    if (roll < 80 && bound.size() != 0) return bound[rng.range(0, bound.size() - 1)];
    if (roll < 95 && open.size() != 0) return open[rng.range(0, open.size() - 1)];
    return -1;
  endfunction

  // Tag of a job that has completed, or of none
  function automatic logic [15:0] stall_idle_tag();
    foreach (stall_episode_jobs[i])
      if (!stall_is_open(stall_episode_jobs[i]) && rng.chance(50)) return jobs[stall_episode_jobs[i]].tag;
    return 16'(next_tag ^ 16'h8000);
  endfunction

  task automatic stall_await_fetched(string what);
    /* verilator no_inline_task */
    longint unsigned deadline;
    deadline = cycle + StallFetchLimit;
    while (stall_head_seen != desc_tail && cycle < deadline) repeat (16) @(posedge clk);
    void'(tb_check(stall_head_seen == desc_tail, {what, ": every descriptor fetched while contexts are free"}));
  endtask

  // Cycles to finish every live job, from the model's decodes, iterations and senses of its
  // whole run. The two engines share the decodes, but the decodes of one job run one after
  // another, so the longest job is added whole. Senses are counted one after another,
  // because a job waiting for its sense can leave an engine idle.
  function automatic longint unsigned stall_backlog_cycles(output longint unsigned engine_cycles,
                                                           output longint unsigned sense_cycles);
    longint unsigned per_sense;
    longint unsigned longest;
    longest = 0;
    per_sense = longint'(u_sense.sense_max) + 2 * longint'(CL_SENSE_BEATS);
    engine_cycles = 0;
    sense_cycles = 0;
    foreach (jobs[i]) begin
      tb_job job;
      int iterations;
      int decodes;
      longint unsigned decode_cycles;
      job = jobs[i];
      if (!job.submitted || job.completed || job.abandoned) continue;
      iterations = job.result[RES_ITERATIONS_TOTAL];
      decodes = job.result[RES_DECODES] + job.result[RES_DECODES_STOPPED];
      // A race job takes the longer of its stopped and unstopped runs
      if (job.race) begin
        int alt_decodes;
        alt_decodes = job.alt_result[RES_DECODES] + job.alt_result[RES_DECODES_STOPPED];
        if (job.alt_result[RES_ITERATIONS_TOTAL] > iterations)
          iterations = job.alt_result[RES_ITERATIONS_TOTAL];
        if (alt_decodes > decodes) decodes = alt_decodes;
      end
      decode_cycles = longint'(iterations + job.total_slack) * StallIterationCycles +
          longint'(decodes + 1) * StallDecodeCycles;
      engine_cycles += decode_cycles;
      if (decode_cycles > longest) longest = decode_cycles;
      sense_cycles += longint'(stall_model_senses(job)) * per_sense;
    end
    return engine_cycles / 2 + longest + sense_cycles;
  endfunction

  task automatic stall_hold(longint unsigned hold_until);
    /* verilator no_inline_task */
    int rounds;
    rounds = 0;
    while (cycle < hold_until || stall_unresolved() != 0) begin
      stall_check_expiries();
      stall_resolve();
      repeat (16) @(posedge clk);
      if (++rounds % 128 == 0) stall_drain_log("while the port is held low");
    end
  endtask

  // Everything drains once the port is open: every job completes, the sense stream and the
  // buffer go quiet, and no context stays active or quarantined
  task automatic stall_drain(string what);
    /* verilator no_inline_task */
    logic [31:0] value;
    int rounds;
    rounds = 0;
    while (live_count != 0 || stall_open.size() != 0 || u_sense.withheld != 0) begin
      // Withheld reads taken after the release are answered too
      u_sense.release_withheld();
      repeat (64) @(posedge clk);
      if (++rounds % 64 == 0) stall_drain_log(what);
    end
    while (!u_sense.stream_idle() || u_sense.outstanding() != 0 || !u_mem.idle()) repeat (64) @(posedge clk);
    repeat (2000) @(posedge clk);
    reg_read(CL_REG_STATUS, value);
    void'(tb_check_eq(value[17:0], 18'h1_0000, {what, ": STATUS once drained (idle, none active or quarantined)"}));
    stall_drain_log(what);
    progress($sformatf("%s: drained", what));
  endtask

  // The port opens, the watchdog goes off, and new descriptors must run
  task automatic stall_release(string what);
    /* verilator no_inline_task */
    tb_job follow[$];
    stall_drain_log(what);
    if (stall_watchdog != 0) stall_set_watchdog(0);
    stall_port_open();
    u_sense.release_withheld();
    progress($sformatf("%s: port released after %0d cycles low", what, cycle - stall_low_from));
    /* verilator unroll_disable */
    for (int f = 0; f < StallFollowUps; f++) begin
      tb_job job;
      new_job(job, (f == 0) ? MaskHard : (MaskHard | MaskRetry), CW_NORMAL, f != 0);
      stall_launch(job, 1'b0);
      follow.push_back(job);
    end
    // Both engines work through the backlog first, so the bound grows with it
    foreach (follow[i]) begin
      longint unsigned limit;
      longint unsigned engine_cycles;
      longint unsigned sense_cycles;
      longint unsigned start;
      int live;
      if (follow[i].completed) continue;
      limit = stall_backlog_cycles(engine_cycles, sense_cycles);
      start = cycle;
      live = live_count;
      await_job(follow[i], int'(limit), {what, ": new descriptor after the release"}, 1'b1);
      progress($sformatf("%s: job %0d of the release done after %0d of %0d cycles (%0d of decodes, %0d of senses) with %0d jobs live",
                         what, follow[i].index, cycle - start, limit, engine_cycles, sense_cycles, live));
    end
    stall_drain(what);
  endtask

  // Jobs posted before and into a stall, then aborts by tag and a low watchdog while the
  // port stays low
  task automatic stall_episode(int kind, int number);
    /* verilator no_inline_task */
    tb_job job;
    string what;
    int opening;
    int stalled;
    int aborts;
    int watchdog_slot;
    int pair_size;
    logic [15:0] pair_tag;
    bit pair_aborted;
    longint unsigned hold_until;
    what = $sformatf("stall_abort episode %0d (%s)", number,
                     (kind == StallAborts) ? "aborts" : (kind == StallWatchdog) ? "watchdog" : "aborts and watchdog");
    cycle_budget = cycle + scaled_budget(StallEpisodeBudget);
    stall_episode_jobs.delete();

    // Traffic with the port open
    u_sense.req_ready_pct = rng.range(40, 100);
    opening = rng.range(0, 10);
    /* verilator unroll_disable */
    for (int i = 0; i < opening; i++) begin
      stall_new_job(job, 1'b0);
      stall_launch(job, 1'b1);
    end
    repeat (rng.range(300, 4000)) @(posedge clk);

    // The port goes low, more jobs come, some of them sharing a tag
    stall_port_low();
    hold_until = cycle + longint'(rng.range(3000, 12000));
    stalled = rng.range(4, (kind == StallAborts) ? 20 : 12);
    /* verilator unroll_disable */
    for (int i = 0; i < stalled; i++) begin
      stall_new_job(job, rng.chance(30));
      stall_launch(job, 1'b1);
    end
    pair_size = (kind != StallWatchdog && rng.chance(50)) ? rng.range(2, 3) : 0;
    pair_tag = '0;
    /* verilator unroll_disable */
    for (int i = 0; i < pair_size; i++) begin
      stall_new_job(job, 1'b1);
      if (i == 0) pair_tag = job.tag;
      job.tag = pair_tag;
      job.words[0][15:0] = pair_tag;
      stall_launch(job, 1'b1);
    end
    stall_await_fetched(what);
    begin
      longint unsigned deadline;
      deadline = cycle + 4000;
      while (!sense_req_valid && cycle < deadline) @(posedge clk);
    end
    repeat (rng.range(200, 1500)) @(posedge clk);

    // Aborts, and the watchdog set low between two of them
    aborts = (kind == StallWatchdog) ? (rng.chance(60) ? 1 : 0) : rng.range(1, 4);
    watchdog_slot = (kind == StallAborts) ? -1 : (kind == StallWatchdog) ? aborts : rng.range(0, aborts);
    pair_aborted = 1'b0;
    /* verilator unroll_disable */
    for (int a = 0; a <= aborts; a++) begin
      int target;
      if (a == watchdog_slot) begin
        stall_set_watchdog(rng.range(1, 2));
        progress($sformatf("%s: WATCHDOG %0d with the port low", what, stall_watchdog));
      end
      if (a == aborts) break;
      if (pair_size != 0 && !pair_aborted && (a == aborts - 1 || rng.chance(30))) begin
        stall_abort(pair_tag);
        pair_aborted = 1'b1;
      end else begin
        target = stall_pick_target(kind == StallWatchdog);
        if (target >= 0) stall_abort(jobs[target].tag);
        else stall_abort(stall_idle_tag());
      end
      repeat (rng.range(100, 1500)) @(posedge clk);
    end

    stall_hold(hold_until);
    stall_release(what);
  endtask

  // 64 jobs of one tag take every context behind a low port, and one ABORT ends them all.
  // Aborts are carried out one at a time, so the j-th completion may take 2,000 cycles for
  // each one.
  task automatic stall_group(int number);
    /* verilator no_inline_task */
    tb_job group[$];
    tb_job job;
    string what;
    logic [15:0] tag;
    logic [31:0] value;
    longint unsigned aborted_at;
    longint unsigned bound;
    longint unsigned hold_until;
    longint unsigned times[$];
    bit used[CL_JOBS];
    int distinct;
    int late;
    what = $sformatf("stall_abort episode %0d (one tag on every context)", number);
    cycle_budget = cycle + scaled_budget(StallEpisodeBudget + StallAbortCycles * StallGroupJobs);
    stall_episode_jobs.delete();
    stall_port_low();
    hold_until = cycle + longint'(rng.range(3000, 12000));
    tag = '0;
    /* verilator unroll_disable */
    for (int i = 0; i < StallGroupJobs; i++) begin
      new_job(job, MaskRetry | (rng.chance(40) ? (rng.range(1, 7) << STEP_VALLEY) : 0), CW_NORMAL, 1'b1);
      if (i == 0) tag = job.tag;
      job.tag = tag;
      job.words[0][15:0] = tag;
      expect_stop(job, CL_STATUS_ABORTED, ABORT_AT_SENSE, 0);
      stall_grouped[job.index] = 1'b1;
      stall_launch(job, 1'b1);
      group.push_back(job);
    end
    stall_await_fetched(what);
    reg_read(CL_REG_STATUS, value);
    void'(tb_check_eq(value[6:0], StallGroupJobs, {what, ": STATUS active jobs"}));
    begin
      longint unsigned deadline;
      deadline = cycle + 4000;
      while (!sense_req_valid && cycle < deadline) @(posedge clk);
      void'(tb_check(sense_req_valid, {what, ": a sense request shown on the port"}));
    end
    repeat (rng.range(200, 1500)) @(posedge clk);

    stall_abort(tag);
    aborted_at = cycle;
    bound = aborted_at + longint'(StallAbortCycles * StallGroupJobs) + StallObserveSlack;
    begin
      int done;
      do begin
        repeat (16) @(posedge clk);
        done = 0;
        foreach (group[i]) if (stall_done_at.exists(group[i].index)) done++;
      end while (cycle < hold_until || (done < StallGroupJobs &&
                 !(stall_tail_read_at > bound && stall_peeked == stall_observed)));
    end

    // The j-th completion within 2,000 cycles for each of the first j aborts
    foreach (group[i]) times.push_back(stall_done_at.exists(group[i].index) ? stall_done_at[group[i].index] : '1);
    times.sort();
    late = -1;
    foreach (times[j]) begin
      if (times[j] > aborted_at + longint'(StallAbortCycles * (j + 1)) + StallObserveSlack) begin
        late = j;
        break;
      end
    end
    stall_bounds_checked++;
    void'(tb_check(late < 0, $sformatf(
                   "%s: ABORT of tag 0x%04h at cycle %0d with the port low since cycle %0d: completion %0d of %0d %s, bound cycle %0d",
                   what, tag, aborted_at, stall_low_from, late + 1, StallGroupJobs,
                   (late >= 0 && times[late] != '1) ? $sformatf("seen at cycle %0d", times[late]) : "not seen",
                   aborted_at + longint'(StallAbortCycles * (late + 1)) + StallObserveSlack)));
    if (late < 0) begin
      reg_read(CL_REG_STATUS, value);
      void'(tb_check_eq(value[6:0], 0, {what, ": STATUS active jobs once every job of the tag completed"}));
      void'(tb_check(value[14:8] != 0 || !sense_req_valid, {what,
                     ": STATUS shows no context quarantined with a request of the tag on the port"}));
    end
    stall_release(what);

    // Every context completed once
    foreach (used[c]) used[c] = 1'b0;
    foreach (group[i]) if (stall_done_ctx.exists(group[i].index)) used[stall_done_ctx[group[i].index]] = 1'b1;
    distinct = 0;
    foreach (used[c]) if (used[c]) distinct++;
    void'(tb_check_eq(distinct, StallGroupJobs, {what, ": contexts of the completions"}));
  endtask

  task automatic test_stall_abort();
    /* verilator no_inline_task */
    int kinds[$];
    cycle_budget = scaled_budget(50_000);
    reset_dut();
    configure(rng.chance(50) ? 8 : 12);
    tune_retry_vectors();
    random_tables();
    u_mem.aw_ready_pct = rng.range(50, 100);
    u_mem.w_ready_pct = rng.range(50, 100);
    u_mem.ar_ready_pct = rng.range(50, 100);
    u_mem.b_valid_pct = rng.range(50, 100);
    u_mem.r_valid_pct = rng.range(50, 100);
    u_mem.b_delay_max = rng.range(0, 100);
    u_mem.r_delay_max = rng.range(0, 100);
    u_mem.decerr_pct = 30;
    u_sense.tvalid_pct = rng.range(60, 100);
    u_sense.sense_min = rng.range(200, 600);
    u_sense.sense_max = u_sense.sense_min + rng.range(0, 1000);
    u_sense.noisy_status = 1'b1;
    u_axil.ready_pct = rng.range(80, 100);
    log_internal_free = 1'b1;
    stall_start();

    kinds = '{StallAborts, StallAborts, StallWatchdog, StallBoth, StallBoth, StallGroup};
    /* verilator unroll_disable */
    for (int i = kinds.size() - 1; i > 0; i--) begin
      int other;
      int kind;
      other = rng.range(0, i);
      kind = kinds[i];
      kinds[i] = kinds[other];
      kinds[other] = kind;
    end
    foreach (kinds[i]) begin
      if (kinds[i] == StallGroup) stall_group(i + 1);
      else stall_episode(kinds[i], i + 1);
    end

    stall_stop();
    u_sense.release_stale();
    while (!u_sense.stream_idle()) @(posedge clk);
    repeat (2000) @(posedge clk);
    $display("stall_abort: %0d stalls, %0d ABORT writes, %0d bounded completions (%0d after an expiry), slowest %0d cycles after its mark; %0d quarantine checks with a completed job's request on the port",
             stall_port_stalls, stall_aborts_written, stall_bounds_checked, stall_expiries_bounded, stall_worst_latency,
             stall_quarantine_checks);
    check_counters(1'b1);
  endtask
