// Reset edges, aborts beside other work and a mixed storm, included in the module body

  // Reset

  // Every register the reset clears, and the table entries a test wrote before it
  task automatic check_reset_state(string when, int group, int page_type, int die);
    /* verilator no_inline_task */
    regbus::read_check(CL_REG_CTRL, 0, '1, {"CTRL ", when});
    regbus::read_check(CL_REG_IRQ_STATUS, 0, '1, {"IRQ_STATUS ", when});
    regbus::read_check(CL_REG_IRQ_MASK, 0, '1, {"IRQ_MASK ", when});
    regbus::read_check(CL_REG_REG_ERROR, 0, '1, {"REG_ERROR ", when});
    regbus::read_check(CL_REG_DESC_HEAD, 0, '1, {"DESC_HEAD ", when});
    regbus::read_check(CL_REG_DESC_TAIL, 0, '1, {"DESC_TAIL ", when});
    regbus::read_check(CL_REG_CPL_HEAD, 0, '1, {"CPL_HEAD ", when});
    regbus::read_check(CL_REG_CPL_TAIL, 0, '1, {"CPL_TAIL ", when});
    regbus::read_check(CL_REG_STAGING_BASE, 0, '1, {"STAGING_BASE ", when});
    regbus::read_check(CL_REG_ERASED_THRESHOLD, 256, '1, {"ERASED_THRESHOLD ", when});
    regbus::read_check(CL_REG_RETRY_LIMIT, 8, '1, {"RETRY_LIMIT ", when});
    regbus::read_check(CL_REG_ITER_LIMIT, 20, '1, {"ITER_LIMIT ", when});
    regbus::read_check(CL_REG_STEPS, 32'h0204, '1, {"STEPS ", when});
    regbus::read_check(CL_REG_RESTART_LIMIT, 2, '1, {"RESTART_LIMIT ", when});
    regbus::read_check(CL_REG_WATCHDOG, 0, '1, {"WATCHDOG ", when});
    regbus::read_check(CL_REG_RETRY_LENGTH, 32'h0001_0101, '1, {"RETRY_LENGTH ", when});
    regbus::read_check(REG_ERR_INJECT, 0, '1, {"ERR_INJECT ", when});
    regbus::read_check(CL_REG_JOBS_DONE, 0, '1, {"JOBS_DONE ", when});
    regbus::read_check(CL_REG_MISCORRECTIONS, 0, '1, {"MISCORRECTIONS ", when});
    regbus::read_check(CL_REG_SENSE_ERRORS, 0, '1, {"SENSE_ERRORS ", when});
    regbus::read_check(CL_REG_AXI_ERRORS, 0, '1, {"AXI_ERRORS ", when});
    regbus::read_check(CL_REG_DECODES, 0, '1, {"DECODES ", when});
    regbus::read_check(CL_REG_ERRLOG_COUNT, 0, '1, {"ERRLOG_COUNT ", when});
    regbus::read_check(CL_REG_ERRLOG_DATA, 0, '1, {"ERRLOG_DATA ", when});
    regbus::read_check(REG_TIMEOUTS, 0, '1, {"TIMEOUTS ", when});
    regbus::read_check(REG_ABORTS, 0, '1, {"ABORTS ", when});
    regbus::read_check(REG_CORRECTED_BITS, 0, '1, {"CORRECTED_BITS ", when});
    regbus::read_check(REG_RESTARTS, 0, '1, {"RESTARTS ", when});
    /* verilator unroll_disable */
    for (int s = 0; s < int'(CL_STEPS); s++)
      regbus::read_check(REG_DELIVERED_STEP + 16'(4 * s), 0, '1, $sformatf("DELIVERED_STEP %0d %s", s, when));
    /* verilator unroll_disable */
    for (int m = 0; m < int'(CL_MEMS); m++) begin
      regbus::read_check(REG_MEM_CORRECTED + 16'(4 * m), 0, '1, $sformatf("MEM_CORRECTED %0d %s", m, when));
      regbus::read_check(REG_MEM_UNCORRECTED + 16'(4 * m), 0, '1, $sformatf("MEM_UNCORRECTED %0d %s", m, when));
    end
    regbus::read_check(history_addr(group, page_type), 0, '1, {"HISTORY ", when});
    regbus::read_check(retry_addr(page_type, 1, 0), 0, '1, {"RETRY_TABLE word 0 ", when});
    regbus::read_check(retry_addr(page_type, 1, 1), 0, '1, {"RETRY_TABLE word 1 ", when});
    regbus::read_check(llr_addr(die, page_type, 0), CL_LLR_DEFAULT_HARD, '1, {"LLR_TABLE ", when});
  endtask

  // STATUS idle once the free context list is refilled, which takes about 64 cycles
  task automatic await_idle(string when);
    /* verilator no_inline_task */
    logic [31:0] value;
    int waited;
    waited = 0;
    do begin
      reg_read(CL_REG_STATUS, value);
      if (value[16]) break;
      repeat (16) @(posedge clk);
      waited += 16;
    end while (waited < 1000);
    void'(tb_check_eq(value, 32'h0001_0000, {"STATUS idle ", when}));
  endtask

  // A few finished jobs, non-default configuration, a refused write and an armed injection,
  // so that a reset has something to clear
  task automatic dirty_state(output int group, output int page_type, output int die);
    /* verilator no_inline_task */
    tb_job job;
    int values[8];
    configure(8);
    start_reader();
    tune_retry_vectors();
    set_retry_length(4, 4, 4);
    set_retry_limit(4);
    for (int t = 0; t < CL_PAGE_TYPES; t++) load_retry_table(t, 4, 1);
    page_type = rng.range(0, CL_PAGE_TYPES - 1);
    group = free_group(page_type);
    die = rng.range(0, CL_DIES - 1);
    set_history(group, page_type, 3);
    foreach (values[i]) values[i] = (i < 4) ? 5 : -5;
    set_llr(die, page_type, 0, values);
    new_job(job, MaskHard | MaskRetry, CW_NORMAL, 1'b1);
    launch(job);
    new_job(job, MaskHard, CW_BAD_CRC, 1'b0);
    launch(job);
    new_job(job, MaskHard, CW_ERASED, 1'b0);
    launch(job);
    wait_done("reset_edges traffic before the reset");
    stop_reader();
    set_steps(3, 5);
    reg_write(CL_REG_WATCHDOG, 32'd7);
    reg_write(CL_REG_RESTART_LIMIT, 32'd1);
    reg_write(CL_REG_ERASED_THRESHOLD, 32'd99);
    reg_write(CL_REG_IRQ_MASK, 32'h3F);
    reg_write(CL_REG_ITER_LIMIT, 32'd0);
    arm_inject(int'(CL_MEM_SOFT), 0, 1'b0, 1'b0, 0);
  endtask

  // The jobs queued with fetching off, each holding its context on a withheld first sense,
  // so every one of the 64 contexts must be taken once
  task automatic fill_contexts(string when);
    /* verilator no_inline_task */
    tb_job held[$];
    logic [31:0] value;
    bit used[CL_JOBS];
    int distinct;
    reg_write(CL_REG_CTRL, 32'h0);
    /* verilator unroll_disable */
    for (int i = 0; i < int'(CL_JOBS); i++) begin
      tb_job job;
      new_job(job, MaskRetry, CW_NORMAL, 1'b0);
      add_sense_fault(job, 0, SENSE_WITHHOLD);
      launch(job);
      held.push_back(job);
    end
    reg_write(CL_REG_CTRL, 32'h1);
    foreach (held[i]) begin
      while (held[i].senses_seen == 0 && cycle < held[i].submit_cycle + 40_000) @(posedge clk);
      void'(tb_check(held[i].senses_seen != 0, $sformatf("%s took no context %s", held[i].describe(), when)));
    end
    foreach (used[c]) used[c] = 1'b0;
    foreach (held[i]) if (held[i].ctx_index >= 0) used[held[i].ctx_index] = 1'b1;
    distinct = 0;
    foreach (used[c]) if (used[c]) distinct++;
    void'(tb_check_eq(distinct, CL_JOBS, {"contexts taken by 64 held jobs ", when}));
    reg_read(CL_REG_STATUS, value);
    void'(tb_check_eq(value[6:0], CL_JOBS, {"STATUS active jobs with every context held ", when}));
    reg_read(CL_REG_DESC_HEAD, value);
    void'(tb_check_eq(value[6:0], desc_tail, {"DESC_HEAD with every context held ", when}));
    progress($sformatf("every context held %s", when));
    u_sense.release_withheld();
    wait_done(when);
  endtask

  task automatic test_reset_edges();
    /* verilator no_inline_task */
    tb_job job;
    int group;
    int page_type;
    int die;
    int gaps[5];
    logic [31:0] value;
    logic [1:0] resp;
    bit ok;
    cycle_budget = scaled_budget(150_000);
    reset_dut();
    await_idle("after the first reset");

    // A pulse on rst_ni that ends before the next clock edge
    dirty_state(group, page_type, die);
    @(posedge clk);
    #0.4;
    rst_n = 1'b0;
    #1.0;
    rst_n = 1'b1;
    scoreboard_reset();
    shadow_reset();
    repeat (4) @(posedge clk);
    check_reset_state("after a reset pulse between two clock edges", group, page_type, die);
    await_idle("after a reset pulse between two clock edges");
    configure(8);
    start_reader();
    launch_fresh(4);
    wait_done("reset_edges after a short pulse");
    stop_reader();
    check_counters(1'b1);

    // Reset again while the block initializes after a release, then all 64 contexts taken
    dirty_state(group, page_type, die);
    gaps = '{1, 2, 5, 17, 40};
    assert_reset();
    repeat (2) @(posedge clk);
    scoreboard_reset();
    shadow_reset();
    /* verilator unroll_disable */
    foreach (gaps[i]) begin
      release_reset();
      repeat (gaps[i]) @(posedge clk);
      assert_reset();
      repeat (i % 2 == 0 ? 1 : 3) @(posedge clk);
    end
    release_reset();
    repeat (4) @(posedge clk);
    check_reset_state("after resets during initialization", group, page_type, die);
    await_idle("after resets during initialization");
    configure(8);
    start_reader();
    tune_retry_vectors();
    fill_contexts("after resets during initialization");
    stop_reader();
    check_counters(1'b1);

    // A register read and a register write whose response is not taken when reset comes:
    // neither response may appear after it
    /* verilator unroll_disable */
    for (int w = 0; w < 2; w++) begin
      bit done;
      done = 1'b0;
      u_axil.ready_pct = 0;
      fork
        begin
          logic [31:0] data;
          logic [1:0] response;
          bit served;
          if (w == 0) regbus::read_raw(16'h0030, 1'b0, data, response, served);
          else regbus::write_raw(CL_REG_IRQ_MASK, 32'h3, 4'hF, 1'b0, response, served);
          void'(tb_check(!served, $sformatf("register %s cut short by a reset", w == 0 ? "read" : "write")));
          done = 1'b1;
        end
      join_none
      repeat (40) @(posedge clk);
      scoreboard_reset();
      shadow_reset();
      assert_reset();
      repeat (3) @(posedge clk);
      u_axil.ready_pct = 80;
      release_reset();
      while (!done) @(posedge clk);
      regbus::read_check(CL_REG_ID, CL_REG_ID_VALUE, '1, "ID after a reset with a register response pending");
      regbus::read_check(CL_REG_IRQ_MASK, 0, '1, "IRQ_MASK after a reset with a register response pending");
      repeat (64) @(posedge clk);
    end

    // Every input driven through a reset: a sense response of an unknown tag that waits
    // for tready, a stray B and R response with SLVERR and every AXI4 ready high until
    // the third edge after the release, and register and descriptor writes from the
    // first moment after it
    new_job(job, MaskHard, CW_NORMAL, 1'b0);
    scoreboard_reset();
    shadow_reset();
    u_mem.reset_stray = 1'b1;
    u_sense.reset_response = 1'b1;
    assert_reset();
    repeat (4) @(posedge clk);
    release_reset();
    regbus::write_raw(CL_REG_DESC_RING, job.words[0], 4'hF, 1'b1, resp, ok);
    void'(tb_check(ok && resp == RESP_OKAY, $sformatf(
                   "descriptor write at the reset release: ok %0b bresp %0d", ok, resp)));
    regbus::read_raw(CL_REG_DESC_RING, 1'b1, value, resp, ok);
    void'(tb_check(ok && resp == RESP_OKAY && value == job.words[0], $sformatf(
                   "descriptor read after the reset release: ok %0b rresp %0d value 0x%08h", ok, resp, value)));
    configure(8);
    start_reader();
    launch(job);
    require(job, CL_STATUS_DELIVERED, CL_STEP_HARD, "reset_edges job after a driven reset");
    wait_done("reset_edges after a driven reset");
    while (!u_sense.stream_idle()) @(posedge clk);
    repeat (64) @(posedge clk);
    stop_reader();
    void'(tb_check_eq(u_mem.stray_taken, 0, "stray AXI4 responses taken"));

    // The response shown through the reset is drained as an unknown tag and logged with
    // the job and generation of its tag, its role, its full length and status OK
    reg_read(CL_REG_ERRLOG_COUNT, value);
    void'(tb_check_eq(value, 1, "ERRLOG_COUNT after a sense response shown through a reset"));
    reg_read(CL_REG_ERRLOG_DATA, value);
    void'(tb_check_eq(value[3:0], CL_LOG_SENSE_TAG, "log code of the response shown through a reset"));
    void'(tb_check_eq(value[31], 1, "log entry valid"));
    void'(tb_check_eq(value[9:4], u_sense.reset_response_tag.job, "log job of the response shown through a reset"));
    void'(tb_check_eq(value[13:10], u_sense.reset_response_tag.gen,
                      "log generation of the response shown through a reset"));
    void'(tb_check_eq(value[19:14], u_sense.reset_response_tag.role,
                      "log role of the response shown through a reset"));
    void'(tb_check_eq(value[28:20], CL_SENSE_BEATS, "log beats of the response shown through a reset"));
    void'(tb_check_eq(value[30:29], CL_SENSE_OK, "log status of the response shown through a reset"));
    check_counters(1'b0);
  endtask

  // Aborts of tags that are not in flight

  task automatic test_abort_edges();
    /* verilator no_inline_task */
    tb_job job;
    tb_job posted[$];
    tb_job last;
    logic [31:0] value;
    int delays[6];
    cycle_budget = scaled_budget(200_000);
    reset_dut();
    configure(8);
    start_reader();
    tune_retry_vectors();
    set_retry_length(4, 4, 4);
    set_retry_limit(4);
    for (int t = 0; t < CL_PAGE_TYPES; t++) load_retry_table(t, 4, 1);

    // Descriptors posted with fetching off are not jobs yet, so their tags are not aborted
    reg_write(CL_REG_CTRL, 32'h0);
    /* verilator unroll_disable */
    for (int i = 0; i < 6; i++) begin
      new_job(job, (i % 2 == 0) ? MaskHard : (MaskHard | MaskRetry), CW_NORMAL, i % 2 == 1);
      launch(job);
      posted.push_back(job);
    end
    /* verilator unroll_disable */
    for (int i = 1; i < 6; i += 2) begin
      abort_tag(posted[i]);
      repeat (8) @(posedge clk);
      reg_read(CL_REG_STATUS, value);
      void'(tb_check_eq(value[17], 0, "STATUS.ABORT_WAITING after an abort of a posted descriptor"));
    end
    regbus::read_check(CL_REG_REG_ERROR, 0, '1, "REG_ERROR after aborts of posted descriptors");
    reg_write(CL_REG_CTRL, 32'h1);
    wait_done("abort_edges posted descriptors");

    // Live jobs that share one tag are all aborted by it, and a live job with another tag
    // is not, each held on a withheld first sense
    begin
      tb_job shared[$];
      tb_job other;
      logic [15:0] tag;
      tag = 16'(next_tag ^ 16'h4000);
      /* verilator unroll_disable */
      for (int i = 0; i < 4; i++) begin
        new_job(job, MaskRetry, CW_NORMAL, 1'b1);
        job.tag = tag;
        job.words[0][15:0] = tag;
        add_sense_fault(job, 0, SENSE_WITHHOLD);
        expect_stop(job, CL_STATUS_ABORTED, ABORT_AT_SENSE, 0);
        launch(job);
        shared.push_back(job);
      end
      new_job(other, MaskRetry, CW_NORMAL, 1'b1);
      add_sense_fault(other, 0, SENSE_WITHHOLD);
      launch(other);
      shared.push_back(other);
      foreach (shared[i]) begin
        while (shared[i].senses_seen == 0 && cycle < shared[i].submit_cycle + 20_000) @(posedge clk);
        void'(tb_check(shared[i].senses_seen != 0, {shared[i].describe(), " issued no sense"}));
      end
      void'(shared.pop_back());
      reg_write(REG_ABORT, 32'(tag));
      foreach (shared[i]) await_job(shared[i], 20_000, "abort_edges shared tag", 1'b1);
      void'(tb_check(!other.completed, {other.describe(), " completed while its sense was withheld"}));
      u_sense.release_withheld();
      await_job(other, 40_000, "abort_edges job beside a shared tag", 1'b1);
      while (!u_sense.stream_idle() || u_sense.outstanding() != 0) repeat (64) @(posedge clk);
    end

    // A tag that completed a moment ago, while a new job takes the context it freed: the
    // other 63 contexts are quarantined, and the abort comes before, with or after the new
    // job's doorbell
    quarantine_contexts(CL_JOBS - 1);
    delays = '{-1, 0, 2, 6, 15, 40};
    /* verilator unroll_disable */
    foreach (delays[d]) begin
      int tail_before;
      reader_hold = 1'b1;
      repeat (32) @(posedge clk);
      reg_read(CL_REG_CPL_TAIL, value);
      tail_before = int'(value[6:0]);
      new_job(last, MaskHard, CW_NORMAL, 1'b0);
      launch(last);
      do begin
        repeat (8) @(posedge clk);
        reg_read(CL_REG_CPL_TAIL, value);
      end while (int'(value[6:0]) == tail_before);
      // Every third new job reads an erased page, decided without a decode
      new_job(job, (d % 2 == 0) ? MaskHard : (MaskHard | MaskRetry), (d % 3 == 2) ? CW_ERASED : CW_NORMAL,
              d % 2 == 1);
      if (delays[d] < 0) abort_tag(last);
      launch(job);
      if (delays[d] >= 0) begin
        repeat (delays[d]) @(posedge clk);
        abort_tag(last);
      end
      reader_hold = 1'b0;
      await_job(job, 40_000, "abort_edges next job", 1'b1);
      void'(tb_check(job.completed_ctx == last.completed_ctx, $sformatf(
                     "%s: the next job took another context than the only free one", job.describe())));
    end
    release_quarantine();

    // Tags that no job has, between jobs in flight
    /* verilator unroll_disable */
    for (int i = 0; i < 8; i++) begin
      new_job(job, (i % 3 == 0) ? (MaskHard | MaskRetry) : MaskHard, CW_NORMAL, i % 3 == 0);
      launch(job);
      reg_write(REG_ABORT, 32'(next_tag ^ 16'h8000));
    end
    wait_done("abort_edges");
    stop_reader();
    check_counters(1'b1);
  endtask

  // Erased pages beside aborts of other tags: the outcome is decided by the first hard read
  // and no abort of another tag may change it
  task automatic erased_next_to_abort(int mask, int delay, int kind, ref tb_job other);
    /* verilator no_inline_task */
    tb_job job;
    new_job(job, mask, CW_ERASED, 1'b0);
    launch(job);
    repeat (delay) @(posedge clk);
    case (kind)
      0: reg_write(REG_ABORT, 32'(next_tag ^ 16'h8000));
      default: abort_tag(other);
    endcase
    await_job(job, 40_000, "erased page beside an abort", 1'b1);
  endtask

  task automatic test_abort_erased();
    /* verilator no_inline_task */
    tb_job job;
    tb_job last;
    logic [31:0] value;
    cycle_budget = scaled_budget(200_000);
    reset_dut();
    configure(8);
    start_reader();
    tune_retry_vectors();
    set_retry_length(4, 4, 4);
    set_retry_limit(4);
    for (int t = 0; t < CL_PAGE_TYPES; t++) load_retry_table(t, 4, 1);

    // An abort of a tag that no job has, swept across the erased job's first read
    /* verilator unroll_disable */
    for (int d = 0; d < 8; d++) begin
      erased_next_to_abort(MaskHard | MaskRetry, 40 * d, 0, last);
      erased_next_to_abort(MaskRetry, 150 * d, 0, last);
    end
    wait_done("abort_erased unknown tags");

    // An abort of the tag of the job that held the same context just before
    quarantine_contexts(CL_JOBS - 1);
    /* verilator unroll_disable */
    for (int d = 0; d < 8; d++) begin
      new_job(last, MaskHard, CW_NORMAL, 1'b0);
      launch(last);
      await_job(last, 40_000, "abort_erased job before the erased one", 1'b1);
      new_job(job, (d % 2 == 0) ? (MaskHard | MaskRetry) : MaskRetry, CW_ERASED, 1'b0);
      launch(job);
      repeat (30 * d) @(posedge clk);
      abort_tag(last);
      await_job(job, 40_000, "abort_erased erased job in the context of the completed one", 1'b1);
      void'(tb_check(job.completed_ctx == last.completed_ctx, $sformatf(
                     "%s: the erased job took another context than the only free one", job.describe())));
    end
    release_quarantine();

    // An erased job whose completion waits for ring room, beside aborts of an unknown tag
    // and of its own tag
    reader_hold = 1'b1;
    launch_fresh(RING_ENTRIES);
    new_job(job, MaskHard | MaskRetry, CW_ERASED, 1'b0);
    launch(job);
    do begin
      repeat (500) @(posedge clk);
      reg_read(CL_REG_STATUS, value);
    end while (value[6:0] != 1 && cycle < job.submit_cycle + 100_000);
    reg_read(CL_REG_CPL_TAIL, value);
    void'(tb_check_eq((int'(value[6:0]) - cpl_head) & 127, RING_ENTRIES, "completion ring fill before the erased job"));
    repeat (2_000) @(posedge clk);
    reg_write(REG_ABORT, 32'(next_tag ^ 16'h8000));
    repeat (200) @(posedge clk);
    abort_tag(job);
    repeat (200) @(posedge clk);
    reader_hold = 1'b0;
    wait_done("abort_erased");
    stop_reader();
    check_counters(1'b1);
  endtask

  // Soft slots and XOR accumulators given back by aborted jobs

  // A job that may be stopped anywhere by its abort: either the model's whole run or ABORTED
  function automatic void may_stop(tb_job job);
    job.race = 1'b1;
    job.race_loose = 1'b1;
    expect_stop(job, CL_STATUS_ABORTED, ABORT_AT_DECODE, 0);
  endfunction

  task automatic test_abort_slots();
    /* verilator no_inline_task */
    tb_job job;
    tb_job batch[$];
    int offsets[6];
    int first_member;
    cycle_budget = scaled_budget(110_000);
    reset_dut();
    soft_setup(12);
    start_reader();
    log_internal_free = 1'b1;
    mem_corrected_loose = 1'b1;

    // Soft jobs aborted from their first soft sense request on: while senses are out, while
    // the slot fills, loads and decodes
    offsets = '{0, 300, 900, 1_800, 3_000, 4_500};
    /* verilator unroll_disable */
    foreach (offsets[i]) begin
      int first_soft;
      find_job(job, MaskSoft2 | MaskSoft3, CW_NORMAL, 185.0, 0.0, CL_STATUS_DELIVERED, CL_STEP_SOFT3,
               "abort_slots soft job");
      first_soft = sense_index(job, CL_ROLE_SOFT_CENTER, 0);
      may_stop(job);
      launch(job);
      job.result[RES_STATUS] = int'(CL_STATUS_ABORTED);
      while (job.senses_seen <= first_soft && !job.completed) @(posedge clk);
      repeat (offsets[i]) @(posedge clk);
      abort_tag(job);
      await_job(job, 60_000, "abort_slots soft job", 1'b1);
      progress($sformatf("abort_slots: soft job aborted %0d cycles after its first soft sense: %s", offsets[i],
                         job.race_stopped ? "ABORTED" : "not stopped"));
    end
    while (!u_sense.stream_idle() || u_sense.outstanding() != 0) repeat (64) @(posedge clk);

    // Every slot must be free again: on long senses all four are held at once
    u_sense.sense_min = 1_500;
    u_sense.sense_max = 3_000;
    soft_jobs_max = 0;
    /* verilator unroll_disable */
    for (int i = 0; i < 6; i++) begin
      find_job(job, MaskSoft2 | MaskSoft3, CW_NORMAL, 170.0, 0.0, CL_STATUS_DELIVERED, CL_STEP_SOFT2,
               "abort_slots soft batch");
      launch(job);
    end
    wait_done("abort_slots soft batch");
    void'(tb_check_eq(soft_jobs_max, CL_SOFT_SLOTS, "jobs holding soft senses at once after the aborts"));
    u_sense.sense_min = 300;
    u_sense.sense_max = 1_500;

    // Stripes aborted from their first member sense request on
    if (CL_XOR_EN) begin
      /* verilator unroll_disable */
      foreach (offsets[i]) begin
        xor_job(job, MaskXor, 1'b0, 5);
        may_stop(job);
        launch(job);
        job.result[RES_STATUS] = int'(CL_STATUS_ABORTED);
        while (job.senses_seen == 0 && !job.completed) @(posedge clk);
        repeat (offsets[i]) @(posedge clk);
        abort_tag(job);
        await_job(job, 60_000, "abort_slots stripe", 1'b1);
        progress($sformatf("abort_slots: stripe aborted %0d cycles after its first member sense: %s", offsets[i],
                           job.race_stopped ? "ABORTED" : "not stopped"));
      end
      while (!u_sense.stream_idle() || u_sense.outstanding() != 0) repeat (64) @(posedge clk);

      // Both accumulators must be free again: on long senses the second stripe senses its
      // members while the first is still at work
      u_sense.sense_min = 3_000;
      u_sense.sense_max = 4_000;
      batch.delete();
      /* verilator unroll_disable */
      for (int i = 0; i < 2; i++) begin
        xor_job(job, MaskXor, 1'b0, 4);
        launch(job);
        batch.push_back(job);
      end
      while (batch[1].senses_seen == 0 && !batch[0].completed) @(posedge clk);
      first_member = batch[1].senses_seen;
      void'(tb_check(first_member != 0 && !batch[0].completed,
                     "second stripe sensed a member while the first held the other accumulator"));
      wait_done("abort_slots stripes");
      u_sense.sense_min = 300;
      u_sense.sense_max = 1_500;
    end
    stop_reader();
    check_counters(1'b1);
  endtask

  // Storm: many jobs in flight with every kind of trouble at once

  bit storm_run;
  int storm_threads;
  int storm_ring_full;
  int storm_register_checks;

  // A refused write that must set its REG_ERROR bit; only this bit is cleared afterwards
  task automatic refuse_bit(logic [15:0] addr, logic [31:0] data, int bit_index, string what);
    /* verilator no_inline_task */
    logic [31:0] value;
    reg_write(addr, data);
    refused_writes++;
    reg_read(CL_REG_REG_ERROR, value);
    void'(tb_check(value[bit_index], $sformatf("REG_ERROR[%0d] after %s (0x%08h)", bit_index, what, value)));
    reg_write(CL_REG_REG_ERROR, 32'h1 << bit_index);
  endtask

  function automatic int launched_jobs();
    int count;
    count = 0;
    foreach (jobs[i]) if (jobs[i].submitted && !jobs[i].abandoned) count++;
    return count;
  endfunction

  // Register reads and writes between the test's own accesses while jobs run
  task automatic register_traffic();
    /* verilator no_inline_task */
    logic [31:0] value;
    logic [31:0] last_count[4];
    logic [15:0] counters[4];
    logic [31:0] build;
    counters = '{CL_REG_JOBS_DONE, CL_REG_DECODES, CL_REG_SENSE_ERRORS, CL_REG_AXI_ERRORS};
    foreach (last_count[i]) last_count[i] = 0;
    build = '0;
    build[15:0] = 16'(CL_Z);
    build[16] = CL_XOR_EN;
    build[17] = CL_HISTORY_EN;
    while (storm_run) begin
      repeat (rng.range(30, 400)) @(posedge clk);
      if (!storm_run) break;
      storm_register_checks++;
      case (rng.range(0, 10))
        10: begin
          // Pop a few entries of the error log while units keep logging
          int held;
          reg_read(CL_REG_ERRLOG_COUNT, value);
          held = int'(value[6:0]);
          /* verilator unroll_disable */
          for (int i = 0; i < held && i < 4; i++) begin
            reg_read(CL_REG_ERRLOG_DATA, value);
            if (!tb_check(value[31], $sformatf("ERRLOG_DATA during traffic 0x%08h not valid", value))) break;
            void'(tb_check(value[3:0] <= CL_LOG_INTERNAL && value[3:0] != CL_LOG_MEM_CORRECTED,
                           $sformatf("ERRLOG_DATA during traffic with code %0d", value[3:0])));
            log_popped[value[3:0]]++;
          end
        end
        0: begin
          regbus::read_check(CL_REG_ID, CL_REG_ID_VALUE, '1, "ID during traffic");
          regbus::read_check(CL_REG_BUILD, build, '1, "BUILD during traffic");
        end
        1: begin
          reg_read(CL_REG_STATUS, value);
          void'(tb_check(int'(value[6:0]) + int'(value[14:8]) <= int'(CL_JOBS), $sformatf(
                         "STATUS during traffic: %0d active and %0d quarantined", value[6:0], value[14:8])));
          void'(tb_check(!value[16] || value[6:0] == 0, "STATUS idle with active jobs"));
        end
        2, 3: begin
          int k;
          k = rng.range(0, 3);
          reg_read(counters[k], value);
          void'(tb_check(value >= last_count[k], $sformatf(
                         "counter 0x%03h went back from %0d to %0d", counters[k], last_count[k], value)));
          last_count[k] = value;
          if (k == 0) begin
            void'(tb_check(int'(value) >= completions, $sformatf(
                           "JOBS_DONE %0d below the %0d completions read", value, completions)));
            void'(tb_check(int'(value) <= launched_jobs(), $sformatf(
                           "JOBS_DONE %0d above the %0d jobs posted", value, launched_jobs())));
          end
        end
        4: begin
          int t;
          int e;
          int d;
          t = rng.range(0, CL_PAGE_TYPES - 1);
          e = rng.range(0, cfg_retry_length[t] - 1);
          d = rng.range(0, CL_DIES - 1);
          reg_read(retry_addr(t, e, 0), value);
          for (int l = 0; l < 4; l++)
            void'(tb_check_eq($signed(value[8*l+:8]), retry_shadow[t][e*CL_LEVELS+l],
                              $sformatf("RETRY_TABLE type %0d entry %0d level %0d during traffic", t, e, l)));
          reg_read(llr_addr(d, t, 0), value);
          for (int i = 0; i < 8; i++)
            void'(tb_check_eq($signed(value[4*i+:4]), llr_shadow[d][t][i],
                              $sformatf("LLR_TABLE die %0d type %0d index %0d during traffic", d, t, i)));
        end
        5: begin
          regbus::read_check(CL_REG_ITER_LIMIT, 32'(cfg_iter_limit), '1, "ITER_LIMIT during traffic");
          regbus::read_check(CL_REG_RETRY_LIMIT, 32'(cfg_retry_limit), '1, "RETRY_LIMIT during traffic");
          regbus::read_check(CL_REG_STEPS, {16'd0, 8'(cfg_sweep_step), 8'(cfg_soft_step)}, '1,
                             "STEPS during traffic");
          regbus::read_check(CL_REG_STAGING_BASE, cfg_staging_base, '1, "STAGING_BASE during traffic");
        end
        6: begin
          case (rng.range(0, 3))
            0: refuse_bit(CL_REG_ITER_LIMIT, 32'd0, CL_REG_ERROR_CONFIG_BIT, "ITER_LIMIT 0 during traffic");
            1: refuse_bit(CL_REG_CPL_HEAD, 32'((cpl_head + 100) & 127), CL_REG_ERROR_CPL_HEAD_BIT,
                          "CPL_HEAD past CPL_TAIL during traffic");
            2: refuse_bit(llr_addr(rng.range(0, CL_DIES - 1), rng.range(0, 2), rng.range(1, 2)), 32'h0000_0800,
                          CL_REG_ERROR_LLR_TABLE_BIT, "LLR_TABLE with -8 during traffic");
            default: refuse_bit(CL_REG_RETRY_LENGTH, 32'h0000_2121, CL_REG_ERROR_CONFIG_BIT,
                                "RETRY_LENGTH 0 during traffic");
          endcase
          regbus::read_check(CL_REG_ITER_LIMIT, 32'(cfg_iter_limit), '1, "ITER_LIMIT after a refused write");
        end
        7: begin
          regbus::write_expect(16'h0030, '1, 4'hF, RESP_SLVERR);
          regbus::read_expect(16'h8000 + 16'(4 * rng.range(0, 1023)), value, RESP_SLVERR);
          regbus::write_expect(CL_REG_ITER_LIMIT, 32'd1, 4'b0001, RESP_SLVERR);
          regbus::write_expect(CL_REG_STEPS, 32'h0101, 4'b0011, RESP_SLVERR);
        end
        8: begin
          reg_write(CL_REG_STEPS, {16'd0, 8'(cfg_sweep_step), 8'(cfg_soft_step)});
          reg_write(CL_REG_IRQ_MASK, 32'h1);
          reg_write(CL_REG_IRQ_STATUS, 32'h7);
        end
        default: begin
          reg_read(CL_REG_DESC_HEAD, value);
          void'(tb_check(((desc_tail - int'(value[6:0])) & 127) <= int'(RING_ENTRIES), $sformatf(
                         "DESC_HEAD %0d more than 64 behind DESC_TAIL %0d", value[6:0], desc_tail)));
          reg_read(CL_REG_CPL_TAIL, value);
          void'(tb_check(((int'(value[6:0]) - cpl_head) & 127) <= int'(RING_ENTRIES), $sformatf(
                         "CPL_TAIL %0d more than 64 ahead of CPL_HEAD %0d", value[6:0], cpl_head)));
        end
      endcase
    end
    storm_threads--;
  endtask

  // The completion reader stops now and then until the ring is full, then drains it
  task automatic ring_edges();
    /* verilator no_inline_task */
    logic [31:0] value;
    while (storm_run) begin
      int waited;
      repeat (rng.range(4_000, 12_000)) @(posedge clk);
      if (!storm_run) break;
      if (live_count < 80) continue;
      reader_hold = 1'b1;
      waited = 0;
      do begin
        repeat (400) @(posedge clk);
        waited += 400;
        reg_read(CL_REG_CPL_TAIL, value);
      end while (((int'(value[6:0]) - cpl_head) & 127) < int'(RING_ENTRIES) && waited < 100_000 && storm_run);
      if (((int'(value[6:0]) - cpl_head) & 127) == int'(RING_ENTRIES)) begin
        storm_ring_full++;
        tb_note("completion ring full");
        repeat (rng.range(0, 2_000)) @(posedge clk);
        reg_read(CL_REG_CPL_TAIL, value);
        void'(tb_check_eq((int'(value[6:0]) - cpl_head) & 127, RING_ENTRIES, "completion ring stays full"));
        reg_read(CL_REG_IRQ_STATUS, value);
        void'(tb_check_eq(value[CL_IRQ_CPL_BIT], 1, "IRQ_STATUS.CPL with a full ring"));
      end
      reader_hold = 1'b0;
      tb_note("completion reader resumes");
    end
    storm_threads--;
  endtask

  // Abort of a job after a delay, whether or not it has completed by then
  task automatic abort_after(tb_job job, int delay);
    /* verilator no_inline_task */
    fork
      begin
        repeat (delay) @(posedge clk);
        abort_tag(job);
      end
    join_none
  endtask

  // Post descriptors with fetching off until the ring holds 64, try a 65th, and abort the
  // tags of two waiting descriptors, which are not jobs yet
  task automatic fill_descriptor_ring(ref int launched);
    /* verilator no_inline_task */
    logic [31:0] value;
    tb_job waiting[$];
    reg_write(CL_REG_CTRL, 32'h0);
    repeat (16) @(posedge clk);
    reg_read(CL_REG_DESC_HEAD, value);
    desc_head_seen = int'(value[6:0]);
    /* verilator unroll_disable */
    while (((desc_tail - desc_head_seen) & 127) < int'(RING_ENTRIES)) begin
      tb_job job;
      random_job(job, 20);
      launch(job);
      launched++;
      waiting.push_back(job);
    end
    regbus::read_check(CL_REG_DESC_TAIL, 32'(desc_tail), '1, "DESC_TAIL with 64 descriptors waiting");
    refuse_bit(CL_REG_DESC_TAIL, 32'((desc_tail + 1) & 127), CL_REG_ERROR_DESC_TAIL_BIT,
               "DESC_TAIL past 64 entries during traffic");
    refuse_bit(CL_REG_DESC_TAIL, 32'((desc_tail - 1) & 127), CL_REG_ERROR_DESC_TAIL_BIT,
               "DESC_TAIL that shrinks the ring during traffic");
    // Every entry belongs to the block now, and a refused write must leave it as posted
    refuse_bit(CL_REG_DESC_RING + 16'(32 * rng.range(0, RING_ENTRIES - 1) + 4 * rng.range(0, 7)), 32'hDEAD_BEEF,
               CL_REG_ERROR_DESC_ENTRY_BIT, "write to a descriptor entry of a full ring during traffic");
    regbus::read_check(CL_REG_DESC_TAIL, 32'(desc_tail), '1, "DESC_TAIL after a refused overfill");
    abort_tag(waiting[0]);
    abort_tag(waiting[waiting.size()-1]);
    reg_write(CL_REG_CTRL, 32'h1);
  endtask

  task automatic test_storm();
    /* verilator no_inline_task */
    int total;
    int launched;
    int aborted;
    int stripes;
    total = (job_scale > 0) ? job_scale : 120;
    cycle_budget = scaled_budget(40_000 + 4_000 * longint'(total));
    reset_dut();
    configure(rng.chance(50) ? 8 : 12);
    reader_irq = 1'b1;
    start_reader();
    tune_retry_vectors();
    randomize_traffic();
    random_tables();
    u_sense.spurious_pct = 1;
    u_sense.inject_spurious(rng.range(2, 6));
    flips_armed = 0;
    doubles_armed = 0;
    flips_withdrawn = 0;
    flip_looks = 0;
    flip_double = 1'b0;
    flip_pending = 1'b0;
    log_internal_free = 1'b1;
    mem_corrected_loose = 1'b1;
    abort_completed_pct = 15;
    storm_ring_full = 0;
    storm_register_checks = 0;
    storm_run = 1'b1;
    storm_threads = 2;
    fork
      register_traffic();
      ring_edges();
    join_none

    // The first 64 descriptors go in with fetching off, so all contexts start at once. Double
    // flips go into the first half only, where no stripe runs, because the member that takes
    // one inside a stripe cannot be told from the ports.
    reg_write(CL_REG_CTRL, 32'h0);
    launched = 0;
    aborted = 0;
    stripes = 0;
    /* verilator unroll_disable */
    while (launched < total) begin
      tb_job job;
      bit second_half;
      second_half = launched >= total / 2;
      if (launched == RING_ENTRIES) reg_write(CL_REG_CTRL, 32'h1);
      while (live_count >= 112) @(posedge clk);
      // A double-bit request still armed when the stripes start is withdrawn first
      if (second_half && flip_double && flip_pending) begin
        retire_flip();
        reg_write(CL_REG_IRQ_STATUS, 32'h20);
      end
      if (launched % 3 == 0) random_flip(second_half, second_half && CL_XOR_EN);
      if (launched == RING_ENTRIES + (total - RING_ENTRIES) / 3) fill_descriptor_ring(launched);
      if (second_half && CL_XOR_EN && rng.chance(20)) begin
        xor_job(job, rng.chance(50) ? MaskXor : (MaskHard | MaskXor), rng.chance(50), rng.range(1, 6));
        stripes++;
        case (rng.range(0, 5))
          0: job.member_sense_fail[rng.range(0, job.members.size() - 1)] = 1'b1;
          1: job.list_error = 1'b1;
          2: job.member_stage_error[rng.range(0, job.members.size() - 1)] = 1'b1;
          default: ;
        endcase
        job.members_ahead = job.member_sense_fail != 0 || job.list_error || job.member_stage_error != 0;
      end else begin
        random_job(job, 25);
      end
      if (rng.chance(20) && !job.members_ahead) begin
        job.race = 1'b1;
        job.race_loose = 1'b1;
        expect_stop(job, CL_STATUS_ABORTED, ABORT_AT_DECODE, 0);
        aborted++;
      end
      launch(job);
      launched++;
      // The abort may come before the outcome is decided even where the model's stop point
      // is never reached (an erased page, a bad descriptor), so the stopped status is ABORTED
      if (job.race) begin
        job.result[RES_STATUS] = int'(CL_STATUS_ABORTED);
        abort_after(job, rng.range(0, 15_000));
      end
      if (launched == total && launched < RING_ENTRIES) reg_write(CL_REG_CTRL, 32'h1);
    end
    wait_done("storm");
    storm_run = 1'b0;
    wait (storm_threads == 0);
    foreach (doubles_open[i]) double_slack(doubles_open[i]);
    doubles_open.delete();
    if (flip_pending) retire_flip();
    abort_completed_pct = 0;
    $display("storm: %0d jobs, %0d stripes, %0d aborted in flight, %0d tags aborted after their completion was read, %0d flips armed (%0d double-bit, %0d withdrawn untaken, %0d matched to a restarted job), completion ring full %0d times, %0d register checks",
             launched, stripes, aborted, aborts_after_completion, flips_armed, doubles_armed, flips_withdrawn,
             doubles_found, storm_ring_full, storm_register_checks);
    void'(tb_check(storm_ring_full != 0, "completion ring filled at least once during the storm"));
    u_sense.release_stale();
    while (!u_sense.stream_idle()) @(posedge clk);
    repeat (2000) @(posedge clk);
    stop_reader();
    check_counters(1'b1);
  endtask

  // Aborts with the decode still in cl_dmem or an engine, the context taken again at once

  // The job is aborted while its load runs (where 0), with its bank loaded behind two
  // 20-iteration decodes (1) or inside an engine (2). Every other context is quarantined or
  // held by the two long decodes, so the job posted right after the abort can only take the
  // aborted job's context, under its next generation, while the old decode may still be on
  // its way out. The new job must complete as the model says (design review R1).
  task automatic reuse_case(int where, ref int reused);
    /* verilator no_inline_task */
    tb_job job;
    tb_job busy[2];
    int starts;
    int reused_before;
    string what;
    what = (where == 0) ? "while loading" : (where == 1) ? "with its bank queued" : "inside an engine";

    // Victim first when it must reach an engine
    if (where == 2) begin
      long_hard_job(job);
      expect_stop(job, CL_STATUS_ABORTED, ABORT_AT_DECODE, 0);
      starts = eng_starts;
      launch(job);
      while (eng_starts == starts) @(posedge clk);
    end
    foreach (busy[e]) begin
      long_hard_job(busy[e]);
      launch(busy[e]);
    end
    while (busy[0].load_cycle == 0 || busy[1].load_cycle == 0) @(posedge clk);
    repeat (600) @(posedge clk);

    if (where == 2) begin
      repeat (rng.range(0, 900)) @(posedge clk);
    end else begin
      new_job(job, MaskHard, CW_NORMAL, 1'b0);
      expect_stop(job, CL_STATUS_ABORTED, ABORT_AT_DECODE, 0);
      if (where == 0) u_mem.r_valid_pct = 3;
      launch(job);
      while (job.load_cycle == 0) @(posedge clk);
      repeat ((where == 0) ? 20 : 4 * CL_CW_BEATS) @(posedge clk);
    end
    abort_tag(job);
    u_mem.r_valid_pct = 80;

    reused_before = reused;
    follow_up(job, reused);
    void'(tb_check(reused == reused_before + 1, $sformatf(
                   "%s aborted %s: the next job took another context than the only free one",
                   job.describe(), what)));
    progress($sformatf("abort_reuse: %s aborted %s, %s", job.describe(), what,
                       status_name(job.result[RES_STATUS])));
    wait_done($sformatf("abort_reuse %s", what));
  endtask

  task automatic test_abort_reuse();
    /* verilator no_inline_task */
    int reused;
    cycle_budget = scaled_budget(150_000);
    reset_dut();
    configure(20);
    start_reader();
    tune_retry_vectors();
    set_retry_length(4, 4, 4);
    set_retry_limit(4);
    for (int t = 0; t < CL_PAGE_TYPES; t++) load_retry_table(t, 4, 1);
    log_internal_free = 1'b1;
    reused = 0;

    // Three contexts left: the victim and the two long decodes
    quarantine_contexts(CL_JOBS - 3);
    /* verilator unroll_disable */
    for (int round = 0; round < 2; round++) begin
      /* verilator unroll_disable */
      for (int where = 0; where < 3; where++) reuse_case(where, reused);
    end
    release_quarantine();
    $display("abort_reuse: the job after an abort took the aborted context %0d of 6 times", reused);

    launch_fresh(2);
    wait_done("abort_reuse");
    stop_reader();
    check_counters(1'b1);
  endtask

  // Responses with a waiting job's tag under another generation

  // RETRY jobs wait for their first read, which is withheld. Copies of each job's tag with
  // the previous, the next and a far generation, and one with the right generation but a
  // role the job does not await, are sent while they wait. Each copy must be drained,
  // counted in SENSE_ERRORS and logged, and must not move its job, which completes as the
  // model says once the real response comes (design review R1 and R4).
  task automatic test_stale_generation();
    /* verilator no_inline_task */
    tb_job job;
    tb_job waiting[$];
    int moves[$];
    int copies;
    int sent_before;
    logic [31:0] value;
    cycle_budget = scaled_budget(40_000);
    reset_dut();
    configure(8);
    start_reader();

    // Earlier jobs move the generations of the contexts on
    launch_fresh(8);
    wait_done("stale_generation earlier jobs");

    /* verilator unroll_disable */
    for (int i = 0; i < 6; i++) begin
      new_job(job, MaskRetry, CW_NORMAL, 1'b0);
      add_sense_fault(job, 0, SENSE_WITHHOLD);
      launch(job);
      require(job, CL_STATUS_DELIVERED, CL_STEP_RETRY, "stale_generation waiting job");
      waiting.push_back(job);
    end
    foreach (waiting[i]) while (waiting[i].senses_seen == 0) @(posedge clk);

    // Copies of each waiting tag
    moves = '{-1, 1, 8};
    sent_before = u_sense.spurious_sent;
    copies = 0;
    foreach (waiting[i]) begin
      copies += u_sense.inject_tag_copies(waiting[i].address, moves, -1);
      copies += u_sense.inject_tag_copies(waiting[i].address, '{0}, int'(CL_ROLE_VALLEY_BASE) + i);
    end
    void'(tb_check_eq(copies, 4 * waiting.size(), "tag copies queued"));
    while (u_sense.spurious_sent < sent_before + copies || !u_sense.stream_idle()) @(posedge clk);
    repeat (2000) @(posedge clk);

    // Drained and counted, and no job moved
    reg_read(CL_REG_SENSE_ERRORS, value);
    void'(tb_check_eq(value, copies, "SENSE_ERRORS after the tag copies"));
    reg_read(CL_REG_STATUS, value);
    void'(tb_check_eq(value[6:0], waiting.size(), "STATUS active jobs after the tag copies"));
    foreach (waiting[i]) begin
      void'(tb_check(!waiting[i].completed && waiting[i].senses_seen == 1 && waiting[i].stage_cycle == 0,
                     $sformatf("%s moved on a copy of its tag (%0d senses, completed %0d)",
                               waiting[i].describe(), waiting[i].senses_seen, waiting[i].completed)));
    end

    u_sense.release_withheld();
    wait_done("stale_generation");
    while (!u_sense.stream_idle()) @(posedge clk);
    repeat (2000) @(posedge clk);
    stop_reader();
    check_counters(1'b1);
  endtask

  // Soft decode requests ahead of hard ones

  // Four 20-iteration HARD decodes take every bank, two decoding and two loaded, and two
  // HARD jobs wait in the hard request queue when a SOFT3 job's decode request comes. The
  // first long decode starts about 2500 cycles before the second, so its bank frees well
  // ahead. cl_dmem serves the soft queue first, so that bank goes to the SOFT3 job and no
  // waiting HARD job may start its load before the second bank frees (design review R12).
  // The soft job's last sense is withheld until the waiting jobs are queued.
  localparam int SoftFirstGap = 2500;
  localparam int SoftFirstMargin = 1000;

  task automatic test_soft_first();
    /* verilator no_inline_task */
    tb_job soft_job;
    tb_job long_jobs[4];
    tb_job waiting[2];
    int n;
    int base;
    int responses_before;
    longint unsigned soft_done;
    longint unsigned second_free;
    cycle_budget = scaled_budget(45_000);
    reset_dut();
    soft_setup(20);
    start_reader();
    u_sense.sense_min = 200;
    u_sense.sense_max = 200;

    // SOFT3 job with its +2 sense withheld
    find_job(soft_job, MaskSoft3, CW_NORMAL, 250.0, 0.0, CL_STATUS_DELIVERED, CL_STEP_SOFT3, "soft_first");
    n = sense_index(soft_job, CL_ROLE_SOFT_PLUS2, 0);
    if (n < 0) $fatal(1, "setup of soft_first: %s has no +2 sense", soft_job.describe());
    add_sense_fault(soft_job, n, SENSE_WITHHOLD);
    launch(soft_job);
    while (soft_job.senses_seen < 5 || u_sense.outstanding() != 0 || !u_sense.stream_idle()) @(posedge clk);
    repeat (500) @(posedge clk);

    // Four long decodes take every bank
    base = eng_start_cycles.size();
    long_hard_job(long_jobs[0]);
    launch(long_jobs[0]);
    while (eng_start_cycles.size() < base + 1) @(posedge clk);
    repeat (SoftFirstGap) @(posedge clk);
    long_hard_job(long_jobs[1]);
    launch(long_jobs[1]);
    while (eng_start_cycles.size() < base + 2) @(posedge clk);
    /* verilator unroll_disable */
    for (int i = 2; i < 4; i++) begin
      long_hard_job(long_jobs[i]);
      launch(long_jobs[i]);
    end
    while (long_jobs[2].load_cycle == 0 || long_jobs[3].load_cycle == 0) @(posedge clk);
    repeat (4 * CL_CW_BEATS) @(posedge clk);

    // Two HARD jobs queue without a bank
    foreach (waiting[i]) begin
      new_job(waiting[i], MaskHard, CW_NORMAL, 1'b0);
      launch(waiting[i]);
    end
    wait_fetched();
    repeat (300) @(posedge clk);
    void'(tb_check(waiting[0].load_cycle == 0 && waiting[1].load_cycle == 0,
                   "soft_first setup: the HARD jobs wait without a bank"));

    // The soft job's last sense, then its decode request, while every bank is held
    responses_before = u_sense.responses_sent;
    u_sense.release_withheld();
    while (u_sense.responses_sent == responses_before) @(posedge clk);
    soft_done = cycle;
    while (eng_start_cycles.size() < base + 4 && !soft_job.completed) @(posedge clk);
    void'(tb_check(eng_start_cycles.size() >= base + 4 && eng_start_cycles[base+2] > soft_done + 300,
                   $sformatf("soft_first setup: last soft beat at cycle %0d before the first bank frees (%0d engine starts since)",
                             soft_done, eng_start_cycles.size() - base - 2)));
    second_free = (eng_start_cycles.size() >= base + 4) ? eng_start_cycles[base+3] : cycle;

    wait_done("soft_first");
    $display("soft_first: last soft beat at %0d, next decodes started at %0d and %0d, waiting HARD loads at %0d and %0d",
             soft_done, eng_start_cycles[base+2], second_free, waiting[0].load_cycle, waiting[1].load_cycle);
    foreach (waiting[i]) begin
      void'(tb_check(waiting[i].load_cycle + SoftFirstMargin >= second_free, $sformatf(
                     "%s loaded at cycle %0d, before the SOFT3 request had the bank freed at about cycle %0d",
                     waiting[i].describe(), waiting[i].load_cycle, eng_start_cycles[base+2])));
    end
    stop_reader();
    check_counters(1'b1);
  endtask

  task automatic run_stress_test(string name);
    /* verilator no_inline_task */
    case (name)
      "reset_edges": test_reset_edges();
      "abort_edges": test_abort_edges();
      "storm": test_storm();
      "abort_erased": test_abort_erased();
      "abort_slots": test_abort_slots();
      "abort_reuse": test_abort_reuse();
      "stale_generation": test_stale_generation();
      "soft_first": test_soft_first();
      default: run_status_test(name);
    endcase
  endtask
