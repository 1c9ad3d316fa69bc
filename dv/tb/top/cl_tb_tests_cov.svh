// Directed tests for paths the CI list leaves unreached, included in the module body

  // Retry tables in which no entry reads an aged wordline back
  task automatic load_failing_retry_tables(int length);
    /* verilator no_inline_task */
    set_retry_length(length, length, length);
    set_retry_limit(length);
    for (int t = 0; t < CL_PAGE_TYPES; t++) load_retry_table(t, length, -1);
  endtask

  // A stopped stripe is held to the steps and senses of the whole run
  function automatic void stop_anywhere(tb_job job, int status);
    job.race = 1'b1;
    job.race_loose = 1'b1;
    job.race_any_stop = 1'b1;
    expect_stop(job, status, ABORT_AT_DECODE, 0);
  endfunction

  task automatic await_completion(tb_job job);
    /* verilator no_inline_task */
    while (!job.completed) repeat (16) @(posedge clk);
  endtask

  // XOR stripes that fail part way, end in a write error, follow a failed ladder, are
  // stopped at any point, or queue for an accumulator with members sensed out of order
  task automatic test_cov_xor();
    /* verilator no_inline_task */
    tb_job job;
    int stopped_count;
    cycle_budget = 6_000_000;
    reset_dut();
    configure(8);
    start_reader();
    if (!CL_XOR_EN) $fatal(1, "test cov_xor needs a build with XOR");
    tune_retry_vectors();
    load_failing_retry_tables(2);
    log_internal_free = 1'b1;

    // Rebuilt payload written with SLVERR
    xor_job(job, MaskXor, 1'b0, 3);
    job.out_write_error = 1'b1;
    launch(job);
    require_reason(job, CL_STATUS_DELIVERY_ERROR, CL_STEP_XOR, CL_REASON_AXI,
                   "cov_xor rebuilt payload write error");
    wait_done("cov_xor rebuilt payload write error");

    // HARD and a two-read walk fail on an aged read, then the stripe rebuilds
    xor_job(job, MaskHard | MaskRetry | MaskXor, 1'b1, 5);
    launch(job);
    require(job, CL_STATUS_DELIVERED, CL_STEP_XOR, "cov_xor after a failed walk");
    wait_done("cov_xor after a failed walk");

    // A member in the middle that does not decode, with later members sensed ahead
    xor_job(job, MaskXor, 1'b0, 9, 2);
    job.members_ahead = 1'b1;
    launch(job);
    require_reason(job, CL_STATUS_UNCORRECTABLE, CL_STEP_XOR, CL_REASON_STRIPE,
                   "cov_xor member 2 of 9 that does not decode");
    wait_done("cov_xor middle member failure");

    // The first member fails to sense and a middle one hits a staging write error
    xor_job(job, MaskXor, 1'b0, 6);
    job.member_sense_fail[0] = 1'b1;
    job.members_ahead = 1'b1;
    launch(job);
    require_reason(job, CL_STATUS_UNCORRECTABLE, CL_STEP_XOR, CL_REASON_SENSE,
                   "cov_xor first member sense failure");
    xor_job(job, MaskXor, 1'b0, 8);
    job.member_stage_error[3] = 1'b1;
    job.members_ahead = 1'b1;
    launch(job);
    require_reason(job, CL_STATUS_UNCORRECTABLE, CL_STEP_XOR, CL_REASON_AXI,
                   "cov_xor middle member staging error");
    wait_done("cov_xor sense and staging failures");

    // Aborts from the list read to the rebuild, each stripe alone
    stopped_count = 0;
    /* verilator unroll_disable */
    for (int i = 0; i < 10; i++) begin
      xor_job(job, MaskXor, 1'b0, 4 + 3 * i);
      stop_anywhere(job, CL_STATUS_ABORTED);
      launch(job);
      repeat (100 + rng.range(0, 800) + 700 * i) @(posedge clk);
      abort_tag(job);
      await_completion(job);
      if (job.race_stopped) stopped_count++;
    end
    $display("cov_xor: %0d of 10 aborted stripes stopped", stopped_count);
    wait_done("cov_xor aborts");

    // Expiry of a long stripe, then one at once with the sense port taking nothing
    reg_write(CL_REG_WATCHDOG, 32'd2);
    xor_job(job, MaskXor, 1'b0, 31);
    stop_anywhere(job, CL_STATUS_TIMEOUT);
    launch(job);
    await_completion(job);
    // The shown member sense stays on the port through the expiry and may be taken after the
    // completion
    u_sense.req_ready_pct = 0;
    xor_job(job, MaskXor, 1'b0, 5);
    stop_anywhere(job, CL_STATUS_TIMEOUT);
    launch(job);
    wait_fetched();
    repeat (3 * WatchdogUnit) @(posedge clk);
    u_sense.req_ready_pct = 60;
    await_completion(job);
    reg_write(CL_REG_WATCHDOG, 32'd0);
    wait_done("cov_xor expiry");

    // Four stripes at once on slow, scattered senses: two wait for an accumulator
    u_sense.sense_min = 200;
    u_sense.sense_max = 4000;
    /* verilator unroll_disable */
    for (int i = 0; i < 4; i++) begin
      xor_job(job, (i % 2 == 0) ? MaskXor : (MaskHard | MaskXor), i % 2 == 1, 7 + 2 * i);
      launch(job);
      require(job, CL_STATUS_DELIVERED, CL_STEP_XOR, "cov_xor stripes at once");
    end
    wait_done("cov_xor stripes at once");
    u_sense.sense_min = 300;
    u_sense.sense_max = 1500;

    stop_reader();
    check_counters(1'b1);
  endtask

  // Aborts that withdraw queued soft senses, ahead of and behind another job's read, and
  // expiries that let a held soft slot go when the job's last sense returns
  task automatic test_cov_stops();
    /* verilator no_inline_task */
    tb_job job;
    tb_job ahead;
    logic [31:0] value;
    cycle_budget = 4_000_000;
    reset_dut();
    soft_setup(12);
    start_reader();
    log_internal_free = 1'b1;

    // SOFT3 alone: its first sense is shown at a port that takes nothing, the rest queue
    /* verilator unroll_disable */
    for (int i = 0; i < 2; i++) begin
      u_sense.req_ready_pct = 0;
      new_stressed_job(job, MaskSoft3, CW_NORMAL, 185.0, 0.0);
      expect_stop(job, (i == 0) ? CL_STATUS_ABORTED : CL_STATUS_TIMEOUT, ABORT_AT_SENSE, 0);
      if (i == 1) reg_write(CL_REG_WATCHDOG, 32'd1);
      launch(job);
      wait_fetched();
      repeat (400) @(posedge clk);
      if (i == 0) abort_tag(job);
      else repeat (2 * WatchdogUnit) @(posedge clk);
      repeat (200) @(posedge clk);
      u_sense.req_ready_pct = 60;
      await_completion(job);
      reg_write(CL_REG_WATCHDOG, 32'd0);
    end
    wait_done("cov_stops soft senses queued");

    // The TIMEOUT bit is sticky until written with 1
    reg_read(CL_REG_IRQ_STATUS, value);
    void'(tb_check(value[CL_IRQ_TIMEOUT_BIT], "IRQ_STATUS.TIMEOUT after a TIMEOUT completion"));
    reg_write(CL_REG_IRQ_STATUS, 32'h1 << CL_IRQ_TIMEOUT_BIT);
    reg_read(CL_REG_IRQ_STATUS, value);
    void'(tb_check_eq(value[CL_IRQ_TIMEOUT_BIT], 0, "IRQ_STATUS.TIMEOUT after W1C"));

    // A retry read shown at the port with a SOFT3 job queued behind it; the port opens a
    // few cycles after the abort, so the read leaves while the queue is withdrawn
    /* verilator unroll_disable */
    for (int i = 0; i < 6; i++) begin
      u_sense.req_ready_pct = 0;
      new_job(ahead, MaskRetry, CW_NORMAL, 1'b1);
      launch(ahead);
      wait_fetched();
      repeat (300) @(posedge clk);
      new_stressed_job(job, (i % 2 == 0) ? MaskSoft3 : MaskValley, CW_NORMAL, 185.0, 0.0);
      expect_stop(job, CL_STATUS_ABORTED, ABORT_AT_SENSE, 0);
      launch(job);
      wait_fetched();
      repeat (400) @(posedge clk);
      abort_tag(job);
      repeat (i) @(posedge clk);
      u_sense.req_ready_pct = 100;
      await_completion(job);
      await_completion(ahead);
      u_sense.req_ready_pct = 60;
    end
    wait_done("cov_stops withdrawn behind a read");

    // Eight VALLEY jobs on fast senses, so sweep counts arrive while other searches read
    u_sense.sense_min = 50;
    u_sense.sense_max = 400;
    u_sense.tvalid_pct = 100;
    /* verilator unroll_disable */
    for (int i = 0; i < 8; i++) begin
      new_stressed_job(job, MaskValley, CW_NORMAL, real'(rng.range(200, 280)), 0.0);
      launch(job);
    end
    wait_done("cov_stops valley searches at once");
    u_sense.sense_min = 300;
    u_sense.sense_max = 1500;
    u_sense.tvalid_pct = 85;

    stop_reader();
    check_counters(1'b1);
  endtask

  // Double-bit errors with RESTART_LIMIT = 0 in each engine memory, the output buffer and
  // the soft slot, so the step fails with MEMORY and the ladder goes on, and in an
  // accumulator at the rebuild
  task automatic test_cov_memory();
    /* verilator no_inline_task */
    tb_job job;
    bit taken;
    int engine;
    cycle_budget = 4_000_000;
    reset_dut();
    soft_setup(12);
    start_reader();
    reg_write(CL_REG_RESTART_LIMIT, 32'd0);
    cfg_restart_limit = 0;

    engine = rng.range(0, 1);
    memory_case(int'(CL_MEM_LLR), engine, 1'b1, 1'b0, 0, "double-bit LLR error at the restart limit");
    memory_case(int'(CL_MEM_APP), 1 - engine, 1'b1, 1'b1, 0, "double-bit APP error at the restart limit");
    memory_case(int'(CL_MEM_Q), engine, 1'b1, 1'b1, 1, "double-bit Q error at the restart limit");
    memory_case(int'(CL_MEM_SIGN), 1 - engine, 1'b1, 1'b1, 1, "double-bit SIGN error at the restart limit");
    memory_case(int'(CL_MEM_ROW), engine, 1'b1, 1'b1, 1, "double-bit ROW error at the restart limit");
    memory_case(int'(CL_MEM_OUT), 0, 1'b1, 1'b0, 0, "double-bit OUT error at the restart limit");

    // Soft slot at the limit: SOFT2 fails with MEMORY and SOFT3 senses into a fresh slot
    taken = 1'b0;
    /* verilator unroll_disable */
    for (int attempt = 0; attempt < 2 && !taken; attempt++) begin
      new_stressed_job(job, MaskSoft2 | MaskSoft3, CW_NORMAL, 170.0, 0.0);
      arm_inject(int'(CL_MEM_SOFT), 0, 1'b1, 1'b0, 0);
      inject_job(job, int'(CL_MEM_SOFT), 1'b1, MEM_FAULT_SOFT, 0, 0, 0, taken);
    end
    void'(tb_check(taken, "double-bit soft slot error at the restart limit taken"));

    // Accumulator of a one-member stripe, found when the rebuild reads it
    if (CL_XOR_EN) begin
      xor_job(job, MaskXor, 1'b0, 1);
      arm_inject(int'(CL_MEM_XOR), 0, 1'b1, 1'b0, 0);
      inject_job(job, int'(CL_MEM_XOR), 1'b1, MEM_FAULT_XOR, 1, 0, 0, taken);
      void'(tb_check(taken, "double-bit accumulator error found at the rebuild taken"));
      require_reason(job, CL_STATUS_UNCORRECTABLE, CL_STEP_XOR, CL_REASON_MEMORY,
                     "cov_memory accumulator error at the rebuild");
    end

    reg_write(CL_REG_RESTART_LIMIT, 32'd2);
    cfg_restart_limit = 2;
    wait_done("cov_memory");
    stop_reader();
    check_counters(1'b1);
  endtask

  // The staging monitor against a planted buffer fault: one slot of an aborted stripe,
  // staged while its context is quarantined, is overwritten with the sense data of an
  // earlier job. The run passes only when the monitor flags that slot, once, and nothing
  // else fails; that one failure is then taken back.
  task automatic test_staging_wrong_job();
    /* verilator no_inline_task */
    tb_job job;
    int failed_before;
    int mismatches_before;
    int members_out;
    cycle_budget = 1_500_000;
    reset_dut();
    configure(8);
    start_reader();
    if (!CL_XOR_EN) $fatal(1, "test staging_wrong_job needs a build with XOR");
    log_internal_free = 1'b1;
    if (fail_fast) $fatal(1, "test staging_wrong_job expects one failed check and cannot run with +fail_fast");

    // Donor: a stripe delivered as usual, whose last checked member read is planted later
    xor_job(job, MaskXor, 1'b0, 3);
    launch(job);
    require(job, CL_STATUS_DELIVERED, CL_STEP_XOR, "staging_wrong_job donor stripe");
    wait_done("staging_wrong_job donor stripe");
    void'(tb_check(staged_slots > 0, "staging_wrong_job donor slots staged and checked"));
    stage_fault_donor = stage_last_checked.request;

    // Slow senses, so the members out at the abort are all staged after it
    u_sense.sense_min = 3000;
    u_sense.sense_max = 5000;
    xor_job(job, MaskXor, 1'b0, 12);
    stop_anywhere(job, CL_STATUS_ABORTED);
    launch(job);
    while (job.senses_seen < 6) @(posedge clk);
    members_out = job.senses_seen;
    failed_before = int'(checks_failed);
    mismatches_before = stage_mismatches;
    stage_fault_slot = -1;
    stage_fault_done = 1'b0;
    stage_fault_ctx = job.ctx_index;
    abort_tag(job);
    await_completion(job);
    wait_done("staging_wrong_job aborted stripe");
    while (u_sense.outstanding() != 0) repeat (64) @(posedge clk);
    repeat (2000) @(posedge clk);
    u_sense.sense_min = 300;
    u_sense.sense_max = 1500;
    $display("staging_wrong_job: %0d member senses out at the abort, planted slot %0d of context %0d",
             members_out, stage_fault_slot % CL_SLOTS_PER_JOB, stage_fault_slot / CL_SLOTS_PER_JOB);

    if (tb_check(
            stage_fault_done &&
            stage_mismatches == mismatches_before + 1 &&
            stage_mismatch_slot == stage_fault_slot &&
            int'(checks_failed) == failed_before + 1,
            $sformatf(
                "staging monitor on the planted slot: fault written %0b, %0d mismatches flagged (slot %0d, planted %0d), %0d checks failed",
                stage_fault_done,
                stage_mismatches - mismatches_before,
                stage_mismatch_slot,
                stage_fault_slot,
                int'(checks_failed) - failed_before)
        )) begin
      checks_failed = failed_before;
      $display("staging_wrong_job: the monitor flagged the planted slot and nothing else");
    end

    stop_reader();
    check_counters(1'b1);
  endtask

  // The staging monitor behind a failed sense: member 0 of a stripe fails while the other
  // members are withheld, and those are staged after the completion, behind the failed
  // response. With plant set the first of their fills gets another stripe's member data, and
  // the run passes only when the monitor flags that slot, once, and nothing else fails.
  task automatic test_staging_failed_sense(bit plant);
    /* verilator no_inline_task */
    tb_job job;
    int failed_before;
    int mismatches_before;
    int behind_before;
    int members_out;
    cycle_budget = scaled_budget(20_000);
    reset_dut();
    configure(8);
    start_reader();
    if (!CL_XOR_EN) $fatal(1, "test %s needs a build with XOR", test_name);
    if (plant && fail_fast)
      $fatal(1, "test %s expects one failed check and cannot run with +fail_fast", test_name);

    // Donor: a stripe delivered as usual
    xor_job(job, MaskXor, 1'b0, 3);
    launch(job);
    require(job, CL_STATUS_DELIVERED, CL_STEP_XOR, "staging_failed_sense donor stripe");
    wait_done("staging_failed_sense donor stripe");
    void'(tb_check(staged_slots > 0, "staging_failed_sense donor slots staged and checked"));
    stage_fault_donor = stage_last_checked.request;

    // Member 0 fails on its first beat and the rest wait
    xor_job(job, MaskXor, 1'b0, 6);
    job.member_sense_fail[0] = 1'b1;
    job.members_ahead = 1'b1;
    launch(job);
    require_reason(job, CL_STATUS_UNCORRECTABLE, CL_STEP_XOR, CL_REASON_SENSE,
                   "staging_failed_sense stripe with a failed first member");
    u_sense.set_plan(job.members[0], '{SENSE_FAIL_FIRST});
    for (int m = 1; m < job.members.size(); m++)
      u_sense.set_plan(job.members[m], '{SENSE_WITHHOLD});
    await_completion(job);
    members_out = u_sense.withheld;
    void'(tb_check(members_out > 0, "staging_failed_sense members withheld at the completion"));

    // Withheld members staged while the context is in quarantine
    failed_before = int'(checks_failed);
    mismatches_before = stage_mismatches;
    behind_before = stage_behind_failed;
    if (plant) begin
      stage_fault_slot = -1;
      stage_fault_done = 1'b0;
      stage_fault_behind_failed = 1'b0;
      stage_fault_ctx = job.ctx_index;
    end
    u_sense.release_withheld();
    while (u_sense.outstanding() != 0) repeat (64) @(posedge clk);
    repeat (2000) @(posedge clk);
    $display("%s: %0d member senses withheld at the completion, %0d fills behind the failed response tied by their data",
             test_name, members_out, stage_behind_failed - behind_before);

    if (!plant) begin
      void'(tb_check(stage_behind_failed > behind_before,
                     "staging_failed_sense fills behind the failed response tied by their data"));
    end else begin
      $display("%s: planted slot %0d of context %0d", test_name, stage_fault_slot % CL_SLOTS_PER_JOB,
               stage_fault_slot / CL_SLOTS_PER_JOB);
      if (tb_check(
              stage_fault_done &&
              stage_fault_behind_failed &&
              stage_mismatches == mismatches_before + 1 &&
              stage_mismatch_slot == stage_fault_slot &&
              int'(checks_failed) == failed_before + 1,
              $sformatf(
                  "staging monitor on the slot planted behind the failed response: fault written %0b behind a failed response %0b, %0d mismatches flagged (slot %0d, planted %0d), %0d checks failed",
                  stage_fault_done,
                  stage_fault_behind_failed,
                  stage_mismatches - mismatches_before,
                  stage_mismatch_slot,
                  stage_fault_slot,
                  int'(checks_failed) - failed_before)
          )) begin
        checks_failed = failed_before;
        $display("%s: the monitor flagged the planted slot and nothing else", test_name);
      end
    end

    stop_reader();
    check_counters(1'b1);
  endtask

  // Staging slots held until the decode result. A member sense needs a free slot of its job,
  // and a slot comes free only when the decode that read it has its result, so member
  // request k (k >= 7) must follow k - 6 finished member decodes. We poll DECODES while the
  // stripe runs and compare it with the member requests seen before each poll was issued.
  // A poll is armed when a member waits, every slot freed so far is taken again and a loaded
  // member is still decoding, which is when a slot freed at the end of its load would have
  // let the waiting member in.
  int hold_requests_over = 0;
  int hold_polls = 0;
  int hold_armed_polls = 0;
  int hold_windows = 0;
  int hold_violations = 0;
  // Fewest cycles from the poll that first showed the decode a member needed to the poll
  // that first showed its sense request, within one poll of the true gap
  longint hold_min_gap = -1;

  task automatic hold_stripe(int count, int sense_min, int sense_max);
    /* verilator no_inline_task */
    tb_job job;
    logic [31:0] value;
    int read_slots;
    int decodes_base;
    int loads_base;
    int last_window;
    bit reported;
    int last_requested;
    longint unsigned shown_at[$];
    read_slots = int'(CL_SLOTS_PER_JOB) - 1;
    u_sense.sense_min = sense_min;
    u_sense.sense_max = sense_max;
    xor_job(job, MaskXor, 1'b0, count);
    reg_read(CL_REG_DECODES, value);
    decodes_base = int'(value);
    loads_base = loaded_slots;
    last_window = -1;
    reported = 1'b0;
    last_requested = 0;
    launch(job);
    require(job, CL_STATUS_DELIVERED, CL_STEP_XOR, $sformatf("staging_hold stripe of %0d members", count));

    // Poll until the completion is read
    while (!job.completed) begin
      int requested;
      int loads;
      int decodes;
      longint unsigned issued;
      requested = job.senses_seen;
      loads = loaded_slots - loads_base;
      issued = cycle;
      reg_read(CL_REG_DECODES, value);
      decodes = int'(value) - decodes_base;
      hold_polls++;
      while (shown_at.size() <= decodes) shown_at.push_back(cycle);
      for (int k = last_requested + 1; k <= requested; k++) begin
        if (k > read_slots && k - read_slots < shown_at.size()) begin
          longint gap;
          gap = longint'(issued) - longint'(shown_at[k-read_slots]);
          if (hold_min_gap < 0 || gap < hold_min_gap) hold_min_gap = gap;
        end
      end
      last_requested = requested;
      if (requested - read_slots > decodes) begin
        hold_violations++;
        if (!reported)
          tb_fail($sformatf(
                  "%s: %0d member senses requested with %0d member decodes finished, so a staging slot was taken before the decode that read it had its result",
                  job.describe(),
                  requested,
                  decodes
                  ));
        reported = 1'b1;
      end
      if (requested < count && requested - read_slots >= decodes && loads > decodes) begin
        hold_armed_polls++;
        if (decodes != last_window) hold_windows++;
        last_window = decodes;
      end
    end
    if (job.senses_seen > read_slots) hold_requests_over += job.senses_seen - read_slots;
    wait_done($sformatf("staging_hold stripe of %0d members", count));
  endtask

  task automatic test_staging_hold();
    /* verilator no_inline_task */
    cycle_budget = scaled_budget(200_000);
    reset_dut();
    configure(8);
    start_reader();
    if (!CL_XOR_EN) $fatal(1, "test staging_hold needs a build with XOR");

    // Fast, default and slow senses
    hold_stripe(int'(CL_XOR_MEMBERS_MAX), 40, 200);
    hold_stripe(rng.range(20, int'(CL_XOR_MEMBERS_MAX) - 1), 300, 1500);
    hold_stripe(rng.range(12, 20), 2000, 4000);
    u_sense.sense_min = 300;
    u_sense.sense_max = 1500;

    $display("staging_hold: %0d member senses into a slot freed by an earlier member, %0d DECODES polls, %0d armed in %0d decode windows, %0d polls over the limit, %0d cycles at least from a decode shown to the sense it freed",
             hold_requests_over, hold_polls, hold_armed_polls, hold_windows, hold_violations, hold_min_gap);
    void'(tb_check(hold_requests_over > 0, "staging_hold member senses into reused slots"));
    void'(tb_check(hold_windows > 0, "staging_hold polls with a member waiting on a loaded slot"));
    stop_reader();
    check_counters(1'b1);
  endtask

  task automatic run_cov_test(string name);
    /* verilator no_inline_task */
    case (name)
      "cov_xor": test_cov_xor();
      "cov_stops": test_cov_stops();
      "cov_memory": test_cov_memory();
      "staging_wrong_job": test_staging_wrong_job();
      "staging_failed_sense": test_staging_failed_sense(1'b1);
      "staging_failed_sense_clean": test_staging_failed_sense(1'b0);
      "staging_hold": test_staging_hold();
      default: run_stress_test(name);
    endcase
  endtask
