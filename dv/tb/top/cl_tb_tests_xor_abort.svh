// XOR stripes aborted and expired while the sense port takes nothing

  // Sizes and waits
  localparam int StripeLong = 31;
  localparam int StripeShort = 4;
  localparam int StripeWaiting = 3;
  localparam int StripeFollowUp = 5;
  localparam int StripeQuietCycles = 500;
  localparam int StripeQuietLimit = 30_000;
  localparam int StripeShowLimit = 20_000;

  // Monitors, on in this test only
  bit stripe_watch = 1'b0;
  tb_job stripe_watched[$];
  int stripe_member_job[longint unsigned];
  longint unsigned stripe_list_open[$];
  longint unsigned stripe_active_cycle;
  logic stripe_req_held_q;

  // The member request the stalled port shows
  longint unsigned stripe_shown_key;
  int stripe_shown_member;

  function automatic int stripe_list_job(longint unsigned addr);
    foreach (stripe_watched[i])
      if (addr >= longint'(stripe_watched[i].list_addr) &&
          addr < longint'(stripe_watched[i].list_addr) + 32 * longint'(stripe_watched[i].members.size()))
        return i;
    return -1;
  endfunction

  function automatic int stripe_lists_open(tb_job job);
    int count;
    count = 0;
    foreach (stripe_list_open[i])
      if (stripe_list_job(stripe_list_open[i]) >= 0 &&
          stripe_watched[stripe_list_job(stripe_list_open[i])] == job)
        count++;
    return count;
  endfunction

  // Any handshake at the buffer or sense ports
  always @(posedge clk) begin
    if (!rst_n || (m_axi_awvalid && m_axi_awready) || (m_axi_wvalid && m_axi_wready) ||
        (m_axi_bvalid && m_axi_bready) || (m_axi_arvalid && m_axi_arready) ||
        (m_axi_rvalid && m_axi_rready) || (sense_req_valid && sense_req_ready) ||
        (sense_tvalid && sense_tready))
      stripe_active_cycle <= cycle;
  end

  // List reads and member requests of stopped stripes. Read client 1 answers in order, so
  // each last beat closes the oldest open list burst.
  always @(posedge clk) begin
    if (!rst_n) begin
      stripe_list_open.delete();
      stripe_req_held_q <= 1'b0;
    end else begin
      if (m_axi_rvalid && m_axi_rready && m_axi_rlast && m_axi_rid == 4'(CL_RD_CLIENT_XOR) &&
          stripe_list_open.size() != 0)
        void'(stripe_list_open.pop_front());
      if (m_axi_arvalid && m_axi_arready && m_axi_arid == 4'(CL_RD_CLIENT_XOR)) begin
        int owner;
        owner = stripe_list_job(longint'(m_axi_araddr));
        if (stripe_watch && owner >= 0 && stripe_watched[owner].completed)
          tb_fail($sformatf("stripe list read 0x%08h of %s after its %s completion", m_axi_araddr,
                            stripe_watched[owner].describe(),
                            status_name(stripe_watched[owner].result[RES_STATUS])));
        stripe_list_open.push_back(longint'(m_axi_araddr));
      end
      if (stripe_watch && sense_req_valid && !stripe_req_held_q) begin
        longint unsigned key;
        key = addr_key(u_sense.request_address(sense_req));
        if (stripe_member_job.exists(key) && stripe_watched[stripe_member_job[key]].completed)
          tb_fail($sformatf("member request tag %h of %s first shown after its %s completion",
                            sense_req.tag, stripe_watched[stripe_member_job[key]].describe(),
                            status_name(stripe_watched[stripe_member_job[key]].result[RES_STATUS])));
      end
      stripe_req_held_q <= sense_req_valid && !sense_req_ready;
    end
  end

  task automatic stripe_launch(output tb_job job, input int count, input string what);
    /* verilator no_inline_task */
    xor_job(job, MaskXor, 1'b0, count);
    foreach (job.members[m]) stripe_member_job[addr_key(job.members[m])] = stripe_watched.size();
    stripe_watched.push_back(job);
    launch(job);
    require(job, CL_STATUS_DELIVERED, CL_STEP_XOR, what);
  endtask

  task automatic await_member_shown(tb_job job, string what);
    /* verilator no_inline_task */
    longint unsigned deadline;
    longint unsigned key;
    deadline = cycle + StripeShowLimit;
    while (!sense_req_valid && cycle < deadline) @(posedge clk);
    key = addr_key(u_sense.request_address(sense_req));
    if (!sense_req_valid || !member_owner.exists(key) || member_owner[key] != job.index) begin
      tb_fail($sformatf("%s: no member request of %s on the stalled port", what, job.describe()));
      report_live();
      finish_run();
    end
    stripe_shown_key = key;
    stripe_shown_member = member_index[key];
    job.ctx_index = int'(sense_req.tag.job);
    job.generation = int'(sense_req.tag.gen);
    void'(tb_check_eq(sense_req.tag.role, int'(CL_ROLE_XOR_BASE) + stripe_shown_member,
                      {what, ": role of the member request shown"}));
    progress($sformatf("%s: %s shows member %0d, context %0d", what, job.describe(), stripe_shown_member,
                       job.ctx_index));
  endtask

  task automatic await_quiet(string what);
    /* verilator no_inline_task */
    longint unsigned deadline;
    deadline = cycle + StripeQuietLimit;
    while (cycle - stripe_active_cycle < StripeQuietCycles && cycle < deadline) repeat (16) @(posedge clk);
    if (!tb_check(cycle - stripe_active_cycle >= StripeQuietCycles, $sformatf(
                  "%s: buffer and sense ports still busy %0d cycles after the stripes were fetched", what,
                  StripeQuietLimit)))
      return;
    progress($sformatf("%s: no handshake since cycle %0d", what, stripe_active_cycle));
  endtask

  function automatic void check_member_shown(tb_job job, string what);
    void'(tb_check(sense_req_valid && addr_key(u_sense.request_address(sense_req)) == stripe_shown_key &&
                   int'(sense_req.tag.job) == job.ctx_index, $sformatf(
                   "%s: member %0d of %s is no longer shown on the stalled port", what, stripe_shown_member,
                   job.describe())));
  endfunction

  // Every list burst of a stopped stripe has had its last beat by the completion
  function automatic void check_lists_closed(tb_job stopped[$], string what);
    foreach (stopped[i])
      void'(tb_check_eq(stripe_lists_open(stopped[i]), 0,
                        {what, ": list bursts open after the completion of ", stopped[i].describe()}));
  endfunction

  // The long stripe with its request on the port, then the short one, both fetched and
  // the ports quiet
  task automatic stripe_setup(output tb_job long_job, output tb_job short_job,
                              output longint unsigned fetched, input string what);
    /* verilator no_inline_task */
    stop_reader();
    stall_port();
    stripe_launch(long_job, StripeLong, what);
    await_member_shown(long_job, what);
    stripe_launch(short_job, StripeShort, what);
    wait_fetched();
    fetched = cycle;
    await_quiet(what);
    check_member_shown(long_job, what);
    expect_counts(2, 2, 0, 0, {what, ", two stripes waiting on the port"});
  endtask

  // The port opens and the shown member request is taken. A stripe whose completion came
  // first is let back into the scoreboard for that one request, which counts as issued.
  task automatic take_member_shown(tb_job job, string what);
    /* verilator no_inline_task */
    longint unsigned deadline;
    bit readmit;
    port_hold_beats = port_staged_beats[job.ctx_index];
    port_hold_ends = port_sense_ends[job.ctx_index];
    readmit = job.completed && job.senses_seen == 0;
    if (readmit) begin
      member_owner[stripe_shown_key] = job.index;
      member_index[stripe_shown_key] = stripe_shown_member;
    end
    open_port();
    deadline = cycle + AbortBound;
    while (job.senses_seen == 0 && cycle < deadline) @(posedge clk);
    void'(tb_check_eq(job.senses_seen, 1, {what, ": member requests of ", job.describe(),
                                           " taken once the port opened"}));
    if (readmit) begin
      member_owner.delete(stripe_shown_key);
      member_index.delete(stripe_shown_key);
    end
  endtask

  // With the port open every job completes and every context is free, and a new stripe
  // rebuilds in full
  task automatic stripe_settle(string what);
    /* verilator no_inline_task */
    tb_job job;
    open_port();
    if (!reader_active) start_reader();
    wait_done(what);
    while (!u_sense.stream_idle() || u_sense.outstanding() != 0) repeat (64) @(posedge clk);
    repeat (500) @(posedge clk);
    expect_counts(0, 0, 0, 0, {what, ", every response staged"});
    stripe_launch(job, StripeFollowUp, {what, ", later stripe"});
    wait_done({what, ", later stripe"});
  endtask

  // Code 10 once for each expired stripe with the XOR step, and code 12 only for the dropped
  // events of a stopped stripe
  task automatic check_stripe_log(tb_job stopped[$], bit expired, string what);
    /* verilator no_inline_task */
    int timeouts[int];
    int dropped;
    pop_log();
    dropped = 0;
    foreach (port_log[i]) begin
      cl_log_t entry;
      int owner;
      entry = port_log[i][30:0];
      owner = -1;
      foreach (stopped[s]) if (int'(entry.job) == stopped[s].completed_ctx) owner = s;
      if (expired && owner >= 0 && entry.code == CL_LOG_TIMEOUT) begin
        timeouts[owner] = timeouts.exists(owner) ? timeouts[owner] + 1 : 1;
        void'(tb_check_eq(entry.info[2:0], CL_STEP_XOR,
                          {what, ": code 10 step of ", stopped[owner].describe()}));
        if (stopped[owner].generation >= 0)
          void'(tb_check_eq(entry.gen, stopped[owner].generation,
                            {what, ": code 10 generation of ", stopped[owner].describe()}));
      end else if (owner >= 0 && entry.code == CL_LOG_INTERNAL && entry.info[16]) begin
        dropped++;
      end else begin
        tb_fail($sformatf("%s: error log entry 0x%08h (code %0d job %0d info 0x%05h) of no stopped stripe",
                          what, port_log[i], entry.code, entry.job, entry.info));
      end
    end
    foreach (stopped[s])
      void'(tb_check_eq(timeouts.exists(s) ? timeouts[s] : 0, expired ? 1 : 0,
                        {what, ": code 10 entries of ", stopped[s].describe()}));
    progress($sformatf("%s: %0d log entries, %0d of them dropped events", what, port_log.size(), dropped));
  endtask

  // Cases 1 and 2: both stripes aborted, the short one first or the long one first
  task automatic stripe_case_aborts(bit long_first);
    /* verilator no_inline_task */
    tb_job long_job;
    tb_job short_job;
    tb_job first;
    tb_job second;
    tb_job group[$];
    tb_job stopped[$];
    longint unsigned fetched;
    longint unsigned first_abort;
    longint unsigned second_abort;
    bit first_done;
    bit second_done;
    string what;
    what = long_first ? "xor_abort case 2" : "xor_abort case 1";
    stripe_setup(long_job, short_job, fetched, what);
    group = '{long_job, short_job};
    first = long_first ? long_job : short_job;
    second = long_first ? short_job : long_job;
    stop_on_sense(first, CL_STATUS_ABORTED);
    stop_on_sense(second, CL_STATUS_ABORTED);

    abort_taken(first, first_abort, what);
    port_deadline[first.index] = first_abort + AbortBound;
    stopped = '{first};
    await_stopped(group, stopped, first_done, what);
    if (first_done) begin
      check_lists_closed(stopped, what);
      check_member_shown(long_job, what);
      // A short stripe's context may wait for the requests queued ahead of its own
      if (long_first) expect_counts(1, 1, 1, 1, {what, ", long stripe aborted"});
      else expect_counts(1, 1, 0, 1, {what, ", short stripe aborted"});
    end

    abort_taken(second, second_abort, what);
    port_deadline[second.index] = second_abort + (first_done ? 1 : 2) * AbortBound;
    stopped = '{second};
    await_stopped(group, stopped, second_done, what);
    stopped = '{first, second};
    if (first_done && second_done) begin
      check_lists_closed(stopped, what);
      expect_counts(0, 0, 1, 2, {what, ", both aborted"});
      check_member_shown(long_job, what);
      take_member_shown(long_job, what);
      check_shown_hold(long_job, 1'b1, what);
    end else begin
      take_member_shown(long_job, what);
      drain_stopped(group, stopped);
      check_shown_hold(long_job, 1'b0, what);
    end
    check_never_shown(short_job, what);
    stripe_settle(what);
    check_stripe_log(stopped, 1'b0, what);
  endtask

  // Case 3: both stripes expire, in an order the block chooses
  task automatic stripe_case_expiry();
    /* verilator no_inline_task */
    tb_job long_job;
    tb_job short_job;
    tb_job group[$];
    longint unsigned fetched;
    longint unsigned enabled;
    longint unsigned due;
    longint unsigned earliest;
    bit all_done;
    string what;
    what = "xor_abort case 3";
    stripe_setup(long_job, short_job, fetched, what);
    group = '{long_job, short_job};
    stop_on_sense(long_job, CL_STATUS_TIMEOUT);
    stop_on_sense(short_job, CL_STATUS_TIMEOUT);

    reg_write(CL_REG_WATCHDOG, 32'd1);
    enabled = cycle;
    // Within two units and 64 cycles of the fetch, or one unit and 64 cycles of the write for
    // a stripe already past the limit; the second expiry is carried out after the first
    due = fetched + 2 * WatchdogUnit + 64;
    if (enabled + WatchdogUnit + 64 > due) due = enabled + WatchdogUnit + 64;
    port_deadline[long_job.index] = due + 2 * AbortBound;
    port_deadline[short_job.index] = due + 2 * AbortBound;
    await_stopped(group, group, all_done, what);
    reg_write(CL_REG_WATCHDOG, 32'd0);
    if (all_done) begin
      earliest = port_written[long_job.index];
      if (port_written[short_job.index] < earliest) earliest = port_written[short_job.index];
      void'(tb_check(earliest <= due + AbortBound, $sformatf(
                     "%s: first expiry written by cycle %0d, deadline %0d", what, earliest,
                     due + AbortBound)));
      check_lists_closed(group, what);
      expect_counts(0, 0, 1, 2, {what, ", both expired"});
      check_member_shown(long_job, what);
      take_member_shown(long_job, what);
      check_shown_hold(long_job, 1'b1, what);
    end else begin
      take_member_shown(long_job, what);
      drain_stopped(group, group);
      check_shown_hold(long_job, 1'b0, what);
    end
    check_never_shown(short_job, what);
    stripe_settle(what);
    check_stripe_log(group, 1'b1, what);
  endtask

  // Case 4: two more stripes wait for one of the two accumulators and are aborted, the one
  // behind first. The two running stripes then deliver once the port opens.
  task automatic stripe_case_waiting();
    /* verilator no_inline_task */
    tb_job long_job;
    tb_job short_job;
    tb_job ahead;
    tb_job behind;
    tb_job group[$];
    tb_job stopped[$];
    longint unsigned fetched;
    longint unsigned aborted;
    bit behind_done;
    bit ahead_done;
    string what;
    what = "xor_abort case 4";
    stripe_setup(long_job, short_job, fetched, what);
    stripe_launch(ahead, StripeWaiting, what);
    wait_fetched();
    repeat (StripeQuietCycles) @(posedge clk);
    stripe_launch(behind, StripeWaiting, what);
    wait_fetched();
    repeat (StripeQuietCycles) @(posedge clk);
    group = '{long_job, short_job, ahead, behind};
    void'(tb_check(!list_read(ahead) && !list_read(behind),
                   {what, ": a stripe without an accumulator read its list"}));
    expect_counts(4, 4, 0, 0, {what, ", two stripes waiting for an accumulator"});
    stop_on_sense(ahead, CL_STATUS_ABORTED);
    stop_on_sense(behind, CL_STATUS_ABORTED);

    // The context stays held while both accumulators belong to stripes waiting on the port
    abort_taken(behind, aborted, what);
    port_deadline[behind.index] = aborted + AbortBound;
    stopped = '{behind};
    await_stopped(group, stopped, behind_done, what);
    if (behind_done) expect_counts(3, 3, 1, 1, {what, ", stripe behind aborted"});

    abort_taken(ahead, aborted, what);
    port_deadline[ahead.index] = aborted + (behind_done ? 1 : 2) * AbortBound;
    stopped = '{ahead};
    await_stopped(group, stopped, ahead_done, what);
    stopped = '{ahead, behind};
    if (behind_done && ahead_done) begin
      repeat (QueueHoldLag + StatusLag) @(posedge clk);
      expect_counts(2, 2, 0, 0, {what, ", both waiting stripes aborted"});
      check_member_shown(long_job, what);
    end
    void'(tb_check(!list_read(ahead) && !list_read(behind),
                   {what, ": an aborted waiting stripe read its list"}));
    check_never_shown(ahead, what);
    check_never_shown(behind, what);

    open_port();
    if (!behind_done || !ahead_done) drain_stopped(group, stopped);
    stripe_settle(what);
    check_stripe_log(stopped, 1'b0, what);
  endtask

  task automatic test_xor_abort();
    /* verilator no_inline_task */
    cycle_budget = scaled_budget(170_000);
    reset_dut();
    configure(8);
    port_setup();
    start_reader();
    if (!CL_XOR_EN) $fatal(1, "test xor_abort needs a build with XOR");
    // Member events that reach the scheduler after an abort are dropped and logged
    log_internal_free = 1'b1;
    stripe_watched.delete();
    stripe_member_job.delete();
    stripe_watch = 1'b1;
    stripe_case_aborts(1'b0);
    stripe_case_aborts(1'b1);
    stripe_case_expiry();
    stripe_case_waiting();
    stop_reader();
    stripe_watch = 1'b0;
    port_watch = 1'b0;
    check_counters(1'b1);
  endtask
