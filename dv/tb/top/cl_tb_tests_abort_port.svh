// Aborts and expiries while the sense port takes nothing, and stripe list read errors

  // An abort or expiry must complete within AbortBound cycles for itself and AbortBound more
  // for every abort or expiry waiting ahead of it, counted from its ABORT write or the cycle
  // its expiry is due, although sense_req_ready_i stays low
  localparam int AbortBound = 2000;
  localparam int PortReadyPct = 60;
  localparam int FreshJobs = 2;
  localparam int FreshJobsShared = 16;

  // Port monitors, on in these tests only
  bit port_watch = 1'b0;
  bit port_held_q;
  // First cycle each job's sense request was shown on the port, by job index
  longint unsigned port_first_shown[int];

  // Staging per context at the ports. Write ID 0 answers in order, so each of its B
  // responses belongs to the oldest open staging burst.
  int port_open_ctx[$];
  int port_open_beats[$];
  int port_staged_beats[CL_JOBS];
  int port_sense_ends[CL_JOBS];
  longint unsigned port_staging_cycle[CL_JOBS];

  // Completions by ring position since the reset: the cycle by which CPL_TAIL showed each,
  // and the write cycle and deadline of each stopped job
  longint unsigned port_written_at[int];
  longint unsigned port_written[int];
  longint unsigned port_deadline[int];
  logic [31:0] port_log[$];
  // Staging counts of the shown job's context when the port opened
  int port_hold_beats;
  int port_hold_ends;
  tb_job port_none[$];

  function automatic int port_job(cl_sense_req_t req);
    longint unsigned key;
    key = addr_key(u_sense.request_address(req));
    if (live_by_addr.exists(key)) return live_by_addr[key];
    if (stopped_by_addr.exists(key)) return stopped_by_addr[key];
    if (member_owner.exists(key)) return member_owner[key];
    return -1;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      port_held_q <= 1'b0;
    end else begin
      if (port_watch && sense_req_valid && !port_held_q) begin
        int index;
        index = port_job(sense_req);
        if (index >= 0) begin
          if (jobs[index].completed)
            tb_fail($sformatf("sense request tag %h of %s first shown after its %s completion",
                              sense_req.tag, jobs[index].describe(),
                              status_name(jobs[index].result[RES_STATUS])));
          if (!port_first_shown.exists(index)) port_first_shown[index] = cycle;
        end
      end
      port_held_q <= sense_req_valid && !sense_req_ready;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      port_open_ctx.delete();
      port_open_beats.delete();
    end else if (port_watch) begin
      if (m_axi_bvalid && m_axi_bready && m_axi_bid == 4'(CL_WR_CLIENT_SENSE) &&
          port_open_ctx.size() != 0) begin
        int ctx;
        int beats;
        ctx = port_open_ctx.pop_front();
        beats = port_open_beats.pop_front();
        if (ctx >= 0) begin
          port_staged_beats[ctx] += beats;
          port_staging_cycle[ctx] = cycle;
        end
      end
      if (m_axi_awvalid && m_axi_awready && m_axi_awid == 4'(CL_WR_CLIENT_SENSE)) begin
        longint unsigned addr;
        addr = longint'(m_axi_awaddr);
        port_open_ctx.push_back((addr >= longint'(cfg_staging_base) && addr < staging_end()) ?
                                int'((addr - longint'(cfg_staging_base)) / JOB_STAGING_BYTES) : -1);
        port_open_beats.push_back(int'(m_axi_awlen) + 1);
      end
      if (sense_tvalid && sense_tready && sense_tlast) begin
        port_sense_ends[sense_tuser.tag.job]++;
        port_staging_cycle[sense_tuser.tag.job] = cycle;
      end
    end
  end

  function automatic bit port_staged(int ctx, int beats_before, int ends_before);
    foreach (port_open_ctx[i]) if (port_open_ctx[i] == ctx) return 1'b0;
    return port_sense_ends[ctx] > ends_before &&
        port_staged_beats[ctx] - beats_before >= int'(CL_CW_BEATS);
  endfunction

  task automatic port_setup();
    /* verilator no_inline_task */
    port_watch = 1'b1;
    port_first_shown.delete();
    port_written_at.delete();
    port_written.delete();
    port_deadline.delete();
    foreach (port_staged_beats[c]) begin
      port_staged_beats[c] = 0;
      port_sense_ends[c] = 0;
      port_staging_cycle[c] = 0;
    end
    status_fetched = 0;
    status_written = 0;
    status_samples = 0;
  endtask

  function automatic void stall_port();
    u_sense.req_ready_pct = 0;
  endfunction

  function automatic void open_port();
    u_sense.req_ready_pct = PortReadyPct;
  endfunction

  // RETRY-only jobs on fresh pages, posted and fetched; a tag of -1 gives each its own
  task automatic post_waiting(ref tb_job posted[$], input int count, input int tag,
                              input bit stopped);
    /* verilator no_inline_task */
    posted.delete();
    /* verilator unroll_disable */
    for (int i = 0; i < count; i++) begin
      tb_job job;
      new_job(job, MaskRetry, CW_NORMAL, 1'b0);
      if (tag >= 0) begin
        job.tag = 16'(tag);
        job.words[0][15:0] = 16'(tag);
      end
      if (stopped) expect_stop(job, CL_STATUS_ABORTED, ABORT_AT_SENSE, 0);
      launch(job);
      if (!stopped) require(job, CL_STATUS_DELIVERED, CL_STEP_RETRY, "abort_port waiting job");
      posted.push_back(job);
    end
    wait_fetched();
  endtask

  // The job whose request the stalled port shows. Its context and generation come from
  // the request's tag, which the completion must then carry.
  task automatic await_shown(tb_job posted[$], output tb_job shown, input string what);
    /* verilator no_inline_task */
    longint unsigned deadline;
    int index;
    deadline = cycle + 20_000;
    while (!sense_req_valid && cycle < deadline) @(posedge clk);
    index = sense_req_valid ? port_job(sense_req) : -1;
    shown = null;
    foreach (posted[i]) if (posted[i].index == index) shown = posted[i];
    if (shown == null) begin
      tb_fail($sformatf("%s: no sense request of the posted jobs on the port", what));
      report_live();
      finish_run();
    end else begin
      shown.ctx_index  = int'(sense_req.tag.job);
      shown.generation = int'(sense_req.tag.gen);
      progress($sformatf("%s: %s shows its request, context %0d", what, shown.describe(),
                         shown.ctx_index));
    end
  endtask

  // The model's run up to a stop while sense 0 is pending, for a job posted unstopped
  task automatic stop_on_sense(tb_job job, int status);
    /* verilator no_inline_task */
    expect_stop(job, status, ABORT_AT_SENSE, 0);
    expect_job(job);
  endtask

  // An ABORT write, which must be taken, and the cycle it was answered in
  task automatic abort_taken(tb_job job, output longint unsigned written, input string what);
    /* verilator no_inline_task */
    logic [31:0] value;
    abort_tag(job);
    written = cycle;
    reg_read(CL_REG_REG_ERROR, value);
    void'(tb_check_eq(value[CL_REG_ERROR_ABORT_BIT], 0, {what, ": REG_ERROR.ABORT after the ABORT write"}));
  endtask

  // CPL_TAIL, with the cycle by which it showed each new completion
  task automatic poll_tail();
    /* verilator no_inline_task */
    longint unsigned from;
    longint unsigned upto;
    int written_before;
    written_before = status_written;
    read_written(from, upto);
    for (int n = written_before; n < status_written; n++) port_written_at[n] = upto;
    note_tail(status_written);
  endtask

  // Completion entries up to CPL_TAIL, read with the ring reader stopped. A job whose
  // context is known takes the completion of its context, and the others of a shared tag
  // take the rest in turn, because their contexts are not shown before the completion.
  task automatic read_ring(tb_job group[$]);
    /* verilator no_inline_task */
    poll_tail();
    while (cpl_head != (status_written & 127)) begin
      logic [31:0] words[8];
      tb_job pick;
      int entry;
      int position;
      entry = cpl_head % RING_ENTRIES;
      /* verilator unroll_disable */
      for (int w = 0; w < 8; w++) reg_read(CL_REG_CPL_RING + 16'(32 * entry + 4 * w), words[w]);
      pick = null;
      foreach (group[i])
        if (pick == null && !group[i].completed && group[i].tag == words[0][15:0] &&
            group[i].ctx_index == int'(words[0][21:16]))
          pick = group[i];
      foreach (group[i])
        if (pick == null && !group[i].completed && group[i].tag == words[0][15:0] &&
            group[i].ctx_index < 0)
          pick = group[i];
      if (pick != null) live_by_tag[int'(pick.tag)] = pick.index;
      position = completions;
      check_completion(words);
      if (pick != null && pick.completed)
        port_written[pick.index] = port_written_at.exists(position) ? port_written_at[position] :
            cycle;
      cpl_head = (cpl_head + 1) & 127;
      reg_write(CL_REG_CPL_HEAD, 32'(cpl_head));
    end
  endtask

  // With the port low, wait for the completions of the stopped jobs until the last
  // deadline, then check each against its own deadline
  task automatic await_stopped(tb_job group[$], tb_job stopped[$], output bit all_done,
                               input string what);
    /* verilator no_inline_task */
    longint unsigned latest;
    int pending;
    latest = 0;
    foreach (stopped[i])
      if (port_deadline[stopped[i].index] > latest) latest = port_deadline[stopped[i].index];
    do begin
      read_ring(group);
      pending = 0;
      foreach (stopped[i]) if (!stopped[i].completed) pending++;
    end while (pending != 0 && cycle <= latest);
    all_done = pending == 0;
    foreach (stopped[i]) begin
      tb_job job;
      longint unsigned deadline;
      job = stopped[i];
      deadline = port_deadline[job.index];
      if (!job.completed) begin
        tb_fail($sformatf("%s: %s not completed by cycle %0d with sense_req_ready_i low", what,
                          job.describe(), deadline));
      end else begin
        progress($sformatf("%s: %s written by cycle %0d, deadline %0d", what, job.describe(),
                           port_written[job.index], deadline));
        void'(tb_check(port_written[job.index] <= deadline, $sformatf(
                       "%s: %s completed by cycle %0d, %0d cycles past its deadline", what, job.describe(),
                       port_written[job.index], port_written[job.index] - deadline)));
      end
    end
  endtask

  // Once the port is open, read the ring until every stopped job has completed; a hang ends
  // at the cycle watchdog
  task automatic drain_stopped(tb_job group[$], tb_job stopped[$]);
    /* verilator no_inline_task */
    int pending;
    do begin
      repeat (32) @(posedge clk);
      read_ring(group);
      pending = 0;
      foreach (stopped[i]) if (!stopped[i].completed) pending++;
    end while (pending != 0);
  endtask

  function automatic void check_still_shown(tb_job job, string what);
    void'(tb_check(sense_req_valid && port_job(sense_req) == job.index, $sformatf(
                   "%s: the request of %s is no longer shown on the stalled port", what, job.describe())));
  endfunction

  function automatic void check_never_shown(tb_job job, string what);
    void'(tb_check(!port_first_shown.exists(job.index) && job.senses_seen == 0, $sformatf(
                   "%s: %s, aborted with its request not shown, had it shown on the port", what,
                   job.describe())));
  endfunction

  // After the job's completion its context stays quarantined until the response to its
  // shown request has been staged. With exclusive set no other context may be held by then,
  // so the count must be 0 from SenseHoldLag cycles after the staging.
  task automatic check_shown_hold(tb_job job, bit exclusive, string what);
    /* verilator no_inline_task */
    longint unsigned deadline;
    longint unsigned from;
    longint unsigned upto;
    logic [31:0] value;
    int ctx;
    int held_reads;
    bit done;
    ctx = job.ctx_index;
    held_reads = 0;
    done = 1'b0;
    deadline = cycle + 40_000;
    while (!done && cycle < deadline) begin
      bit staged;
      timed_read(CL_REG_STATUS, value, from, upto);
      staged = port_staged(ctx, port_hold_beats, port_hold_ends);
      if (!staged || upto <= port_staging_cycle[ctx]) begin
        held_reads++;
        void'(tb_check(value[14:8] != 0, $sformatf(
                       "%s: no quarantined context before the shown request of %s was staged", what,
                       job.describe())));
      end else if (from >= port_staging_cycle[ctx] + SenseHoldLag) begin
        if (exclusive)
          void'(tb_check_eq(value[14:8], 0, $sformatf(
                            "%s: quarantined contexts %0d cycles after the shown request of %s was staged",
                            what, from - port_staging_cycle[ctx], job.describe())));
        done = 1'b1;
      end
    end
    if (!done) tb_fail($sformatf("%s: the shown request of %s was never staged", what, job.describe()));
    progress($sformatf("%s: %0d STATUS reads before the shown request was staged at cycle %0d", what,
                       held_reads, port_staging_cycle[ctx]));
  endtask

  // Every error log entry, popped
  task automatic pop_log();
    /* verilator no_inline_task */
    logic [31:0] value;
    cl_log_t entry;
    int held;
    port_log.delete();
    reg_read(CL_REG_ERRLOG_COUNT, value);
    held = int'(value[6:0]);
    /* verilator unroll_disable */
    for (int i = 0; i < held; i++) begin
      reg_read(CL_REG_ERRLOG_DATA, value);
      entry = value[30:0];
      log_popped[entry.code]++;
      port_log.push_back(value);
    end
  endtask

  // One code 10 entry for each expired job, with its context and the RETRY step, and no
  // other entry, so none for an ABORT
  task automatic check_expiry_log(tb_job expired[$], string what);
    /* verilator no_inline_task */
    int found[int];
    pop_log();
    foreach (port_log[i]) begin
      cl_log_t entry;
      bit matched;
      entry = port_log[i][30:0];
      matched = 1'b0;
      foreach (expired[e]) begin
        if (entry.code == CL_LOG_TIMEOUT && int'(entry.job) == expired[e].completed_ctx) begin
          matched = 1'b1;
          found[e] = found.exists(e) ? found[e] + 1 : 1;
          void'(tb_check_eq(entry.info[2:0], CL_STEP_RETRY,
                            {what, ": code 10 step of ", expired[e].describe()}));
          if (expired[e].generation >= 0)
            void'(tb_check_eq(entry.gen, expired[e].generation, {what, ": code 10 generation of ",
                                                                 expired[e].describe()}));
        end
      end
      if (!matched)
        tb_fail($sformatf("%s: error log entry 0x%08h (code %0d job %0d info 0x%05h) of no expiry", what,
                          port_log[i], entry.code, entry.job, entry.info));
    end
    foreach (expired[e])
      void'(tb_check_eq(found.exists(e) ? found[e] : 0, 1,
                        {what, ": code 10 entries of ", expired[e].describe()}));
  endtask

  // With the port open every job completes, every response is staged and every context is
  // free, and new descriptors run in the freed contexts
  task automatic settle_port(int fresh, string what);
    /* verilator no_inline_task */
    open_port();
    if (!reader_active) start_reader();
    wait_done(what);
    while (!u_sense.stream_idle() || u_sense.outstanding() != 0) repeat (64) @(posedge clk);
    repeat (500) @(posedge clk);
    expect_counts(0, 0, 0, 0, {what, ", every response staged"});
    /* verilator unroll_disable */
    for (int i = 0; i < fresh; i++) begin
      tb_job job;
      new_job(job, MaskRetry, CW_NORMAL, 1'b0);
      launch(job);
      require(job, CL_STATUS_DELIVERED, CL_STEP_RETRY, {what, ", new descriptor"});
    end
    wait_done({what, ", new descriptors"});
  endtask

  // Case A: three jobs, the shown one and a queued one aborted 200 cycles apart, the third
  // run once the port opens
  task automatic port_case_aborts();
    /* verilator no_inline_task */
    tb_job posted[$];
    tb_job stopped[$];
    tb_job shown;
    tb_job queued;
    longint unsigned shown_abort;
    longint unsigned queued_abort;
    bit all_done;
    string what;
    what = "abort_port case A";
    stop_reader();
    stall_port();
    post_waiting(posted, 3, -1, 1'b0);
    await_shown(posted, shown, what);
    queued = (posted[0] == shown) ? posted[1] : posted[0];
    expect_counts(3, 3, 0, 0, {what, ", three jobs waiting"});
    stop_on_sense(shown, CL_STATUS_ABORTED);
    stop_on_sense(queued, CL_STATUS_ABORTED);
    repeat (500) @(posedge clk);
    abort_taken(shown, shown_abort, what);
    repeat (200) @(posedge clk);
    abort_taken(queued, queued_abort, what);
    port_deadline[shown.index] = shown_abort + AbortBound;
    port_deadline[queued.index] = queued_abort + 2 * AbortBound;
    stopped = '{shown, queued};
    await_stopped(posted, stopped, all_done, what);
    if (all_done) begin
      expect_counts(1, 1, 1, 2, {what, ", both aborted"});
      check_still_shown(shown, what);
      take_shown(shown, what);
      check_shown_hold(shown, 1'b1, what);
    end else begin
      take_shown(shown, what);
      drain_stopped(posted, stopped);
      check_shown_hold(shown, 1'b0, what);
    end
    check_never_shown(queued, what);
    settle_port(FreshJobs, what);
    check_expiry_log(port_none, what);
  endtask

  // The shown job is aborted and the watchdog turned on, so the queued job expires behind
  // that abort
  task automatic port_case_expiry();
    /* verilator no_inline_task */
    tb_job posted[$];
    tb_job stopped[$];
    tb_job shown;
    tb_job expired;
    longint unsigned started;
    longint unsigned enabled;
    longint unsigned shown_abort;
    longint unsigned due;
    bit all_done;
    string what;
    what = "abort_port watchdog";
    stop_reader();
    stall_port();
    post_waiting(posted, 2, -1, 1'b0);
    started = cycle;
    await_shown(posted, shown, what);
    expired = (posted[0] == shown) ? posted[1] : posted[0];
    stop_on_sense(shown, CL_STATUS_ABORTED);
    stop_on_sense(expired, CL_STATUS_TIMEOUT);
    repeat (500) @(posedge clk);
    abort_taken(shown, shown_abort, what);
    reg_write(CL_REG_WATCHDOG, 32'd1);
    enabled = cycle;
    // A job times out more than one whole unit after its start and within two units and
    // 64 cycles, or within one unit and 64 cycles of the write for one already past it
    due = started + 2 * WatchdogUnit + 64;
    if (enabled + WatchdogUnit + 64 > due) due = enabled + WatchdogUnit + 64;
    port_deadline[shown.index] = shown_abort + AbortBound;
    port_deadline[expired.index] = due + 2 * AbortBound;
    stopped = '{shown, expired};
    await_stopped(posted, stopped, all_done, what);
    reg_write(CL_REG_WATCHDOG, 32'd0);
    if (all_done) begin
      expect_counts(0, 0, 1, 2, {what, ", aborted and expired"});
      check_still_shown(shown, what);
      take_shown(shown, what);
      check_shown_hold(shown, 1'b1, what);
    end else begin
      take_shown(shown, what);
      drain_stopped(posted, stopped);
      check_shown_hold(shown, 1'b0, what);
    end
    check_never_shown(expired, what);
    settle_port(FreshJobs, what);
    stopped = '{expired};
    check_expiry_log(stopped, what);
  endtask

  // One ABORT matches all 64 contexts. The completions may come one at a time, so the n-th
  // has n deadlines.
  task automatic port_case_shared();
    /* verilator no_inline_task */
    tb_job posted[$];
    tb_job shown;
    logic [15:0] tag;
    longint unsigned aborted;
    int base;
    int written;
    int late;
    int sent;
    string what;
    what = "abort_port 64 jobs of one tag";
    tag = 16'(next_tag ^ 16'h4000);
    stop_reader();
    stall_port();
    post_waiting(posted, CL_JOBS, int'(tag), 1'b1);
    await_shown(posted, shown, what);
    expect_counts(CL_JOBS, CL_JOBS, 0, 0, {what, ", every context taken"});
    poll_tail();
    base = status_written;
    reg_write(REG_ABORT, 32'(tag));
    aborted = cycle;
    regbus::read_check(CL_REG_REG_ERROR, 0, 32'(1) << CL_REG_ERROR_ABORT_BIT,
                       {what, ": REG_ERROR.ABORT after the ABORT write"});
    while (status_written - base < int'(CL_JOBS) &&
           cycle <= aborted + longint'(AbortBound) * longint'(status_written - base + 1))
      poll_tail();
    written = status_written - base;
    late = 0;
    for (int n = 0; n < written; n++)
      if (port_written_at[base+n] > aborted + longint'(AbortBound) * longint'(n + 1)) late++;
    void'(tb_check(written == int'(CL_JOBS) && late == 0, $sformatf(
                   "%s: %0d completions written with sense_req_ready_i low, %0d of them late, by cycle %0d",
                   what, written, late, cycle)));
    if (written == int'(CL_JOBS)) begin
      expect_counts(0, 0, 1, CL_JOBS, {what, ", all aborted"});
      read_ring(posted);
      check_still_shown(shown, what);
      take_shown(shown, what);
      check_shown_hold(shown, 1'b1, what);
    end else begin
      // Read once all are written, so every job that had its request taken on the way is
      // told apart by its context
      take_shown(shown, what);
      while (status_written - base < int'(CL_JOBS)) begin
        repeat (32) @(posedge clk);
        poll_tail();
      end
      read_ring(posted);
      check_shown_hold(shown, 1'b0, what);
    end
    sent = 0;
    foreach (posted[i])
      if (posted[i] != shown && (port_first_shown.exists(posted[i].index) || posted[i].senses_seen != 0))
        sent++;
    void'(tb_check_eq(sent, 0, {what, ": jobs aborted with their requests not shown that had them shown"}));
    settle_port(FreshJobsShared, what);
    check_expiry_log(port_none, what);
  endtask

  // Case B: ten jobs, and the last one posted is aborted while the first waits on the port
  task automatic port_case_last();
    /* verilator no_inline_task */
    tb_job posted[$];
    tb_job stopped[$];
    tb_job shown;
    tb_job last;
    longint unsigned last_abort;
    bit all_done;
    string what;
    what = "abort_port case B";
    stop_reader();
    stall_port();
    post_waiting(posted, 10, -1, 1'b0);
    await_shown(posted, shown, what);
    last = posted[posted.size()-1];
    if (last == shown) $fatal(1, "setup of %s: the last job posted shows its request first", what);
    stop_on_sense(last, CL_STATUS_ABORTED);
    repeat (1000) @(posedge clk);
    abort_taken(last, last_abort, what);
    port_deadline[last.index] = last_abort + AbortBound;
    stopped = '{last};
    await_stopped(posted, stopped, all_done, what);
    if (all_done) expect_counts(9, 9, 0, 1, {what, ", last job aborted"});
    open_port();
    if (!all_done) drain_stopped(posted, stopped);
    check_never_shown(last, what);
    settle_port(FreshJobs, what);
    check_expiry_log(port_none, what);
  endtask

  // Case C: a job queued behind the shown request is aborted, and its context is free at
  // its completion write
  task automatic port_case_behind();
    /* verilator no_inline_task */
    tb_job posted[$];
    tb_job stopped[$];
    tb_job shown;
    tb_job behind;
    longint unsigned behind_abort;
    int base;
    bit all_done;
    string what;
    what = "abort_port case C";
    stop_reader();
    stall_port();
    post_waiting(posted, 3, -1, 1'b0);
    await_shown(posted, shown, what);
    behind = (posted[0] == shown) ? posted[1] : posted[0];
    expect_counts(3, 3, 0, 0, {what, ", three jobs waiting"});
    stop_on_sense(behind, CL_STATUS_ABORTED);
    poll_tail();
    base = status_written;
    abort_taken(behind, behind_abort, what);
    port_deadline[behind.index] = behind_abort + AbortBound;
    while (status_written == base && cycle <= port_deadline[behind.index]) poll_tail();
    if (status_written != base) expect_counts(2, 2, 0, 0, {what, ", right after the completion write"});
    stopped = '{behind};
    await_stopped(posted, stopped, all_done, what);
    open_port();
    if (!all_done) drain_stopped(posted, stopped);
    check_never_shown(behind, what);
    settle_port(FreshJobs, what);
    check_expiry_log(port_none, what);
  endtask

  task automatic test_abort_port();
    /* verilator no_inline_task */
    cycle_budget = scaled_budget(150_000);
    reset_dut();
    configure(20);
    port_setup();
    start_reader();
    set_retry_limit(1);
    port_case_aborts();
    port_case_expiry();
    port_case_shared();
    port_case_last();
    port_case_behind();
    stop_reader();
    port_watch = 1'b0;
    check_counters(1'b1);
  endtask

  // Stripe list read errors

  // The job's list moved to a fresh 4 KB page, at a 16-beat boundary plus an offset that
  // keeps a list of up to 16 members inside one 16-beat block and a longer one in two bursts
  task automatic place_list(tb_job job);
    /* verilator no_inline_task */
    longint unsigned addr;
    int count;
    count = job.members.size();
    addr = (next_buffer_addr + 4095) / 4096 * 4096 + 512 * longint'(rng.range(0, 3)) +
        32 * longint'(rng.range(0, (16 - count % 16) % 16));
    /* verilator unroll_disable */
    for (int m = 0; m < count; m++)
      u_mem.write_beat(addr + 32 * m, u_mem.read_beat(longint'(job.list_addr) + 32 * m));
    next_buffer_addr = addr + 32 * longint'(count);
    job.list_addr = 32'(addr);
    job.words[5] = job.list_addr;
  endtask

  // The list beat of member failed answers resp, the others OKAY. The scoreboard checks the
  // completion against the model's runs with the error on that record or an earlier one.
  task automatic list_error_case(int count, int failed, logic [1:0] resp, string what);
    /* verilator no_inline_task */
    tb_job job;
    longint unsigned beat_addr;
    int found;
    xor_job(job, MaskXor, 1'b0, count);
    place_list(job);
    job.list_error = 1'b1;
    beat_addr = longint'(job.list_addr) + 32 * longint'(failed);
    list_pinned_member = failed;
    list_pinned_decerr = resp == RESP_DECERR;
    launch(job);
    require_reason(job, CL_STATUS_UNCORRECTABLE, CL_STEP_XOR, CL_REASON_STRIPE, what);
    await_job(job, 40_000, what);
    while (!u_sense.stream_idle() || u_sense.outstanding() != 0) repeat (64) @(posedge clk);
    repeat (500) @(posedge clk);
    void'(tb_check(!u_mem.read_beat_rule_armed(beat_addr), $sformatf(
                   "%s: no list read carried the beat of member %0d", what, failed)));
    /* verilator unroll_disable */
    for (int m = failed; m < count; m++)
      void'(tb_check(!job.member_seen[m],
                     $sformatf("%s: member %0d, from the failed beat on, was sensed", what, m)));
    progress($sformatf("%s: %0d members sensed ahead of the failure", what, $countones(job.member_seen)));

    pop_log();
    found = 0;
    foreach (port_log[i]) begin
      cl_log_t entry;
      entry = port_log[i][30:0];
      if (entry.code == CL_LOG_AXI_READ) begin
        found++;
        void'(tb_check_eq(entry.info[4:0], failed,
                          {what, ": code 4 info, the member whose record could not be read"}));
        void'(tb_check_eq(entry.job, job.completed_ctx, {what, ": code 4 job"}));
        if (job.generation >= 0) void'(tb_check_eq(entry.gen, job.generation, {what, ": code 4 generation"}));
      end else if (entry.code != CL_LOG_INTERNAL) begin
        tb_fail($sformatf("%s: unexpected error log entry 0x%08h (code %0d)", what, port_log[i],
                          entry.code));
      end
    end
    void'(tb_check_eq(found, 1, {what, ": code 4 entries"}));
  endtask

  task automatic test_list_error();
    /* verilator no_inline_task */
    cycle_budget = scaled_budget(40_000);
    reset_dut();
    configure(8);
    port_setup();
    start_reader();
    if (!CL_XOR_EN) $fatal(1, "test list_error needs a build with XOR");
    // Late member events of the failed job are dropped and may be logged
    log_internal_free = 1'b1;
    list_error_case(8, 5, RESP_SLVERR, "list_error, 8 members, SLVERR on member 5");
    list_error_case(8, 5, RESP_DECERR, "list_error, 8 members, DECERR on member 5");
    list_error_case(20, 17, RESP_SLVERR, "list_error, 20 members, SLVERR on member 17");
    stop_reader();
    port_watch = 1'b0;
    check_counters(1'b1);
  endtask
