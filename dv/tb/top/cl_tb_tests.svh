// Tests of cl_tb_top, included in the module body

  // Retry vectors found on an aged probe wordline, one per page type
  byte good_offsets[CL_PAGE_TYPES][CL_LEVELS];

  task automatic tune_retry_vectors();
    /* verilator no_inline_task */
    byte best[CL_LEVELS];
    /* verilator unroll_disable */
    for (int t = 0; t < CL_PAGE_TYPES; t++) begin
      int errors;
      foreach (scratch_kinds[i]) scratch_kinds[i] = int'(CW_NORMAL);
      void'(cl_tb_program(63, 16'hFFF0 + t, 12'hFFF, scratch_kinds, aged_retention_mv, 0.0));
      errors = cl_tb_best_offsets(63, 16'hFFF0 + t, 12'hFFF, t, 0, 80, 1, best);
      foreach (best[l]) good_offsets[t][l] = best[l];
      tb_note($sformatf("page type %0d: best vector %p leaves %0d raw errors", t, best, errors));
    end
  endtask

  // A retry vector: the good one scaled by num/den
  function automatic void scaled_vector(int page_type, int num, int den, output byte vector[CL_LEVELS]);
    for (int l = 0; l < CL_LEVELS; l++) vector[l] = byte'(int'(good_offsets[page_type][l]) * num / den);
  endfunction

  // Retry table with the good vector at entry k and failing vectors elsewhere
  task automatic load_retry_table(int page_type, int length, int good_entry);
    /* verilator no_inline_task */
    byte vector[CL_LEVELS];
    /* verilator unroll_disable */
    for (int e = 0; e < length; e++) begin
      if (e == good_entry) scaled_vector(page_type, 1, 1, vector);
      else if (e % 2 == 0) scaled_vector(page_type, 0, 1, vector);
      else scaled_vector(page_type, -1, 2, vector);
      set_retry_entry(page_type, e, vector);
    end
  endtask

  function automatic void require(tb_job job, int status, int step, string scenario);
    if (job.result[RES_STATUS] != status || job.result[RES_LAST_STEP] != step) begin
      $fatal(1, "setup of %s: model gives %s, step %0d, reason %0d for %s; the test needs %s, step %0d",
             scenario, status_name(job.result[RES_STATUS]), job.result[RES_LAST_STEP], job.result[RES_REASON],
             job.describe(), status_name(status), step);
    end
  endfunction

  // Sense fault at walk position n; the ladder model sees it as a failed sense
  function automatic void add_sense_fault(tb_job job, int n, sense_fault_e fault);
    while (job.sense_faults.size() <= n) job.sense_faults.push_back(SENSE_GOOD);
    job.sense_faults[n] = fault;
    if (!(fault inside {SENSE_GOOD, SENSE_WITHHOLD, SENSE_DUPLICATE})) job.sense_fail_mask[n] = 1'b1;
  endfunction

  task automatic new_job(output tb_job job, input int step_mask, input cw_kind_e kind, input bit aged,
                         input int page_type = -1, input int group = -1);
    /* verilator no_inline_task */
    nand_addr_t address;
    if (page_type < 0) page_type = rng.range(0, CL_PAGE_TYPES - 1);
    if (group < 0) group = free_group(page_type);
    address = new_address(group, page_type, rng.range(0, 3));
    create_job(job, address, step_mask, kind, aged);
  endtask

  task automatic check_history(int group, int page_type, string what);
    /* verilator no_inline_task */
    regbus::read_check(history_addr(group, page_type), 32'(history_shadow[3*group+page_type]), 32'h1F, what);
  endtask

  localparam int MaskHard = 1 << STEP_HARD;
  localparam int MaskRetry = 1 << STEP_RETRY;
  localparam int MaskValley = 1 << STEP_VALLEY;
  localparam int MaskSoft2 = 1 << STEP_SOFT2;
  localparam int MaskSoft3 = 1 << STEP_SOFT3;
  localparam int MaskXor = 1 << STEP_XOR;

  // One HARD job delivered
  task automatic test_smoke();
    /* verilator no_inline_task */
    tb_job job;
    cycle_budget = scaled_budget(5_000);
    reset_dut();
    configure(20);
    start_reader();
    new_job(job, MaskHard, CW_NORMAL, 1'b0);
    launch(job);
    require(job, CL_STATUS_DELIVERED, CL_STEP_HARD, "smoke");
    wait_done("smoke");
    stop_reader();
    check_counters(1'b1);
  endtask

  // HARD fails, the walk delivers at entry k and the history follows
  task automatic test_hard_retry();
    /* verilator no_inline_task */
    tb_job job;
    int page_type;
    int good_entry;
    int group_a;
    int group_c;
    int group_d;
    int group_e;
    cycle_budget = scaled_budget(135_000);
    reset_dut();
    configure(8);
    start_reader();
    tune_retry_vectors();
    page_type = rng.range(0, CL_PAGE_TYPES - 1);
    good_entry = 3;
    set_retry_length(8, 8, 8);
    set_retry_limit(8);
    load_retry_table(page_type, 8, good_entry);
    group_a = free_group(page_type);

    // First job of the group walks from entry 0
    new_job(job, MaskHard | MaskRetry, CW_NORMAL, 1'b1, page_type, group_a);
    launch(job);
    require(job, CL_STATUS_DELIVERED, CL_STEP_RETRY, "hard_retry first walk");
    if (job.result[RES_RETRY_ENTRY] != good_entry || job.result[RES_RETRY_READS] != good_entry + 1)
      $fatal(1, "setup of hard_retry: model delivers at entry %0d after %0d reads", job.result[RES_RETRY_ENTRY],
             job.result[RES_RETRY_READS]);
    wait_done("hard_retry first walk");
    check_history(group_a, page_type, "HISTORY after the first walk");

    // A later job of the same group starts at the stored entry, or at entry 0 without history
    new_job(job, MaskHard | MaskRetry, CW_NORMAL, 1'b1, page_type, group_a);
    launch(job);
    require(job, CL_STATUS_DELIVERED, CL_STEP_RETRY, "hard_retry second walk");
    if (job.result[RES_RETRY_READS] != (CL_HISTORY_EN ? 1 : good_entry + 1))
      $fatal(1, "setup of hard_retry: second walk takes %0d reads", job.result[RES_RETRY_READS]);
    wait_done("hard_retry second walk");

    // RETRY alone from the same group
    new_job(job, MaskRetry, CW_NORMAL, 1'b1, page_type, group_a);
    launch(job);
    require(job, CL_STATUS_DELIVERED, CL_STEP_RETRY, "hard_retry without HARD");
    wait_done("hard_retry without HARD");

    // Software history that wraps around the table
    group_c = free_group(page_type);
    set_history(group_c, page_type, 5);
    check_history(group_c, page_type, "HISTORY written by software");
    new_job(job, MaskHard | MaskRetry, CW_NORMAL, 1'b1, page_type, group_c);
    launch(job);
    require(job, CL_STATUS_DELIVERED, CL_STEP_RETRY, "hard_retry wrapped walk");
    wait_done("hard_retry wrapped walk");
    check_history(group_c, page_type, "HISTORY after the wrapped walk");

    // History at or above the table length is taken modulo the length
    group_d = free_group(page_type);
    set_history(group_d, page_type, 8 + good_entry);
    new_job(job, MaskRetry, CW_NORMAL, 1'b1, page_type, group_d);
    launch(job);
    require(job, CL_STATUS_DELIVERED, CL_STEP_RETRY, "hard_retry history above the length");
    wait_done("hard_retry history above the length");
    check_history(group_d, page_type, "HISTORY after a walk from a history above the length");

    // The walk runs out of reads
    set_retry_limit(2);
    group_e = free_group(page_type);
    new_job(job, MaskHard | MaskRetry, CW_NORMAL, 1'b1, page_type, group_e);
    launch(job);
    require(job, CL_STATUS_UNCORRECTABLE, CL_STEP_RETRY, "hard_retry limit");
    wait_done("hard_retry limit");
    check_history(group_e, page_type, "HISTORY untouched by a failed walk");
    check_history(group_a, page_type, "HISTORY of the first group at the end");

    stop_reader();
    check_counters(1'b1);
  endtask

  // Erased pages with and without HARD, and with the HARD input lost
  task automatic test_erased();
    /* verilator no_inline_task */
    tb_job job;
    tb_job batch[$];
    cycle_budget = scaled_budget(60_000);
    reset_dut();
    configure(8);
    start_reader();
    tune_retry_vectors();
    set_retry_length(4, 4, 4);
    set_retry_limit(4);
    for (int t = 0; t < CL_PAGE_TYPES; t++) load_retry_table(t, 4, 1);

    new_job(job, MaskHard | MaskRetry, CW_ERASED, 1'b0);
    launch(job);
    require(job, CL_STATUS_ERASED, CL_STEP_HARD, "erased with HARD");
    new_job(job, MaskRetry, CW_ERASED, 1'b0);
    launch(job);
    require(job, CL_STATUS_ERASED, CL_STEP_RETRY, "erased without HARD");
    new_job(job, MaskHard | MaskRetry, CW_ERASED, 1'b0);
    job.hard_load_error = 1'b1;
    launch(job);
    require(job, CL_STATUS_ERASED, CL_STEP_RETRY, "erased with the HARD input read failing");
    new_job(job, MaskHard | MaskRetry, CW_NORMAL, 1'b1);
    job.hard_load_error = 1'b1;
    launch(job);
    require(job, CL_STATUS_DELIVERED, CL_STEP_RETRY, "programmed page with the HARD input read failing");
    wait_done("erased pages");

    // A threshold above the zero count of programmed data
    set_erased_threshold(CL_N / 2 + CL_N / 8);
    new_job(job, MaskHard, CW_NORMAL, 1'b0);
    launch(job);
    require(job, CL_STATUS_ERASED, CL_STEP_HARD, "threshold above programmed data");
    wait_done("erased threshold high");

    // Threshold zero: an erased page is decoded and fails
    set_erased_threshold(0);
    new_job(job, MaskHard | MaskRetry, CW_ERASED, 1'b0);
    launch(job);
    require(job, CL_STATUS_UNCORRECTABLE, CL_STEP_RETRY, "threshold zero");
    wait_done("erased threshold zero");

    stop_reader();
    check_counters(1'b1);
  endtask

  // Descriptor variants that must be refused, each on a fresh job
  task automatic launch_bad_descriptors();
    /* verilator no_inline_task */
    tb_job job;
    int variants;
    variants = CL_XOR_EN ? 11 : 10;
    /* verilator unroll_disable */
    for (int v = 0; v < variants; v++) begin
      int status;
      new_job(job, MaskHard | MaskRetry, CW_NORMAL, 1'b0);
      status = CL_STATUS_BAD_DESCRIPTOR;
      case (v)
        0: job.words[0][22 + rng.range(0, 9)] = 1'b1;
        1: job.words[1][10 + rng.range(0, 21)] = 1'b1;
        2: job.words[2][28 + rng.range(0, 3)] = 1'b1;
        3: job.words[6][5 + rng.range(0, 26)] = 1'b1;
        4: job.words[7][rng.range(0, 31)] = 1'b1;
        5: job.words[1][7:6] = 2'd3;
        6: job.words[0][21:16] = '0;
        7: job.words[4][4:0] = 5'(8 * rng.range(1, 3));
        8: job.words[3][4:0] = 5'(8 * rng.range(1, 3));
        9: begin
          // XOR on a build without it is ignored, so only unbuilt steps remain
          job.words[0][21:16] = 6'(MaskXor);
          job.words[5] = 32'h0000_1004;
          job.words[6] = 32'd3;
          status = CL_XOR_EN ? CL_STATUS_BAD_DESCRIPTOR : CL_STATUS_UNCORRECTABLE;
        end
        10: begin
          job.words[0][21:16] = 6'(MaskXor | MaskHard);
          job.words[5] = 32'h0008_0000;
          job.words[6] = '0;
        end
        default: ;
      endcase
      launch(job);
      if (job.result[RES_STATUS] != status) $fatal(1, "setup of bad descriptor %0d: model gives %s", v,
                                                   status_name(job.result[RES_STATUS]));
    end

    // Not bad: a misaligned input address with HARD off, and a valid stripe list
    new_job(job, MaskRetry, CW_NORMAL, 1'b1);
    job.words[3][4:0] = 5'd16;
    launch(job);
    require(job, CL_STATUS_DELIVERED, CL_STEP_RETRY, "misaligned input with HARD off");
    new_job(job, MaskHard | MaskXor, CW_NORMAL, 1'b0);
    job.words[5] = 32'h0009_0000;
    job.words[6] = 32'd3;
    launch(job);
    require(job, CL_STATUS_DELIVERED, CL_STEP_HARD, "valid stripe list");
  endtask

  // Sense, AXI, miscorrection and descriptor errors
  task automatic test_errors();
    /* verilator no_inline_task */
    tb_job job;
    cycle_budget = scaled_budget(50_000);
    reset_dut();
    log_exact = 1'b1;
    configure(8);
    start_reader();
    tune_retry_vectors();
    set_retry_length(4, 4, 4);
    set_retry_limit(4);
    for (int t = 0; t < CL_PAGE_TYPES; t++) load_retry_table(t, 4, 2);
    u_sense.spurious_pct = 3;
    u_sense.inject_spurious(3);

    // Sense failures and wrong lengths
    new_job(job, MaskRetry, CW_NORMAL, 1'b1);
    add_sense_fault(job, 0, SENSE_FAIL_MID);
    launch(job);
    require(job, CL_STATUS_UNCORRECTABLE, CL_STEP_RETRY, "sense failure mid-stream");
    new_job(job, MaskRetry, CW_NORMAL, 1'b1);
    add_sense_fault(job, 1, SENSE_FAIL_FIRST);
    launch(job);
    new_job(job, MaskHard | MaskRetry, CW_NORMAL, 1'b1);
    add_sense_fault(job, 0, SENSE_FAIL_LAST);
    launch(job);
    new_job(job, MaskRetry, CW_NORMAL, 1'b1);
    add_sense_fault(job, 0, SENSE_SHORT);
    launch(job);
    require(job, CL_STATUS_UNCORRECTABLE, CL_STEP_RETRY, "short response");
    new_job(job, MaskRetry, CW_NORMAL, 1'b1);
    add_sense_fault(job, 1, SENSE_LONG);
    launch(job);
    require(job, CL_STATUS_UNCORRECTABLE, CL_STEP_RETRY, "long response");

    // SLVERR on a staging write, a staged load, the HARD input and data out
    new_job(job, MaskRetry, CW_NORMAL, 1'b1);
    job.stage_error_mask[1] = 1'b1;
    launch(job);
    require(job, CL_STATUS_UNCORRECTABLE, CL_STEP_RETRY, "staging write error");
    new_job(job, MaskRetry, CW_NORMAL, 1'b1);
    job.load_error_mask[0] = 1'b1;
    launch(job);
    require(job, CL_STATUS_UNCORRECTABLE, CL_STEP_RETRY, "staged load error");
    new_job(job, MaskHard, CW_NORMAL, 1'b0);
    job.hard_load_error = 1'b1;
    launch(job);
    require(job, CL_STATUS_UNCORRECTABLE, CL_STEP_HARD, "HARD input read error");
    new_job(job, MaskHard, CW_NORMAL, 1'b0);
    job.out_write_error = 1'b1;
    launch(job);
    require(job, CL_STATUS_DELIVERY_ERROR, CL_STEP_HARD, "data-out write error");

    // Miscorrections: zero syndrome with a wrong CRC
    new_job(job, MaskHard, CW_BAD_CRC, 1'b0);
    launch(job);
    require(job, CL_STATUS_UNCORRECTABLE, CL_STEP_HARD, "miscorrection");
    if (job.result[RES_REASON] != CL_REASON_MISCORRECTION)
      $fatal(1, "setup of miscorrection: model reason %0d", job.result[RES_REASON]);
    new_job(job, MaskHard | MaskRetry, CW_BAD_CRC, 1'b0);
    launch(job);

    // Bad descriptors, and a step that is not built (only XOR can be left out)
    launch_bad_descriptors();
    if (!CL_XOR_EN) begin
      new_job(job, MaskXor, CW_NORMAL, 1'b0);
      job.words[5] = 32'h000A_0000;
      job.words[6] = 32'd3;
      launch(job);
      require(job, CL_STATUS_UNCORRECTABLE, CL_STEP_NONE, "only unbuilt steps");
      if (job.result[RES_REASON] != CL_REASON_NO_STEP) $fatal(1, "setup of unbuilt steps: model reason %0d",
                                                              job.result[RES_REASON]);
    end

    wait_done("errors");
    while (u_sense.spurious_budget != 0) @(posedge clk);
    repeat (2000) @(posedge clk);
    stop_reader();
    check_counters(1'b1);
  endtask

  // Launch a batch of HARD jobs on fresh pages
  task automatic launch_fresh(int count);
    /* verilator no_inline_task */
    tb_job job;
    /* verilator unroll_disable */
    for (int i = 0; i < count; i++) begin
      new_job(job, MaskHard, CW_NORMAL, 1'b0);
      launch(job);
    end
  endtask

  // 64 completions waiting in a full ring while more jobs finish
  task automatic test_ring_full();
    /* verilator no_inline_task */
    int total;
    int expected_decodes;
    int waited;
    logic [31:0] value;
    total = (job_scale > 0) ? job_scale : 100;
    cycle_budget = scaled_budget(10_000 + 1_100 * longint'(total));
    reset_dut();
    configure(8);
    reader_hold = 1'b1;
    start_reader();
    launch_fresh(total);
    expected_decodes = 0;
    foreach (jobs[i]) if (jobs[i].submitted) expected_decodes += jobs[i].result[RES_DECODES];

    // Every decode done: the ring holds 64 and the rest wait with their outcome
    waited = 0;
    do begin
      repeat (2000) @(posedge clk);
      waited += 2000;
      reg_read(CL_REG_DECODES, value);
    end while (int'(value) < expected_decodes && waited < 40_000 * total);
    void'(tb_check_eq(value, expected_decodes, "DECODES with the ring full and jobs waiting"));
    repeat (2000) @(posedge clk);
    reg_read(CL_REG_CPL_TAIL, value);
    void'(tb_check_eq(value[6:0], (total >= RING_ENTRIES) ? RING_ENTRIES : total, "CPL_TAIL with the ring full"));
    reg_read(CL_REG_JOBS_DONE, value);
    void'(tb_check_eq(value, (total >= RING_ENTRIES) ? RING_ENTRIES : total, "JOBS_DONE with the ring full"));
    reg_read(CL_REG_STATUS, value);
    void'(tb_check_eq(value[6:0], (total > RING_ENTRIES) ? total - RING_ENTRIES : 0,
                      "STATUS active jobs waiting for the ring"));
    reg_read(CL_REG_IRQ_STATUS, value);
    void'(tb_check_eq(value[CL_IRQ_CPL_BIT], 1, "IRQ_STATUS.CPL with a full ring"));
    void'(tb_check_eq(irq, 1, "irq_o with a full ring and CPL enabled"));

    // Drain slowly so the ring refills
    reader_delay = 200;
    reader_hold = 1'b0;
    wait_done("ring_full");
    void'(tb_check_eq(completions, total, "completions read"));
    void'(tb_check(max_cpl_fill == RING_ENTRIES, $sformatf("ring fill seen by the reader %0d", max_cpl_fill)));
    stop_reader();
    check_counters(1'b0);
  endtask

  // Long senses and many walks at once
  task automatic test_retry_long_sense();
    /* verilator no_inline_task */
    tb_job job;
    int total;
    total = (job_scale > 0) ? job_scale : 48;
    cycle_budget = scaled_budget(10_000 + 8_000 * longint'(total));
    reset_dut();
    configure(6);
    reader_irq = 1'b1;
    start_reader();
    tune_retry_vectors();
    u_sense.sense_min = 2000;
    u_sense.sense_max = 6000;
    set_retry_length(6, 6, 6);
    set_retry_limit(6);
    for (int t = 0; t < CL_PAGE_TYPES; t++) load_retry_table(t, 6, 3);
    /* verilator unroll_disable */
    for (int i = 0; i < total; i++) begin
      int page_type;
      int group;
      page_type = rng.range(0, CL_PAGE_TYPES - 1);
      group = free_group(page_type);
      if (rng.chance(50)) set_history(group, page_type, rng.range(0, 5));
      new_job(job, rng.chance(30) ? (MaskHard | MaskRetry) : MaskRetry, CW_NORMAL, 1'b1, page_type, group);
      launch(job);
    end
    wait_done("retry_long_sense");
    void'(tb_check(staged_slots > 0 && loaded_slots > 0, $sformatf("staged %0d and loaded %0d slots",
                                                                    staged_slots, loaded_slots)));
    stop_reader();
    check_counters(1'b1);
  endtask

  // Random knobs of the bus models
  task automatic randomize_traffic();
    /* verilator no_inline_task */
    u_mem.aw_ready_pct = rng.range(30, 100);
    u_mem.w_ready_pct = rng.range(30, 100);
    u_mem.ar_ready_pct = rng.range(30, 100);
    u_mem.b_valid_pct = rng.range(30, 100);
    u_mem.r_valid_pct = rng.range(30, 100);
    u_mem.b_delay_max = rng.chance(50) ? rng.range(0, 60) : rng.range(100, 400);
    u_mem.r_delay_max = rng.chance(50) ? rng.range(0, 60) : rng.range(100, 400);
    u_mem.decerr_pct = 30;
    u_sense.req_ready_pct = rng.range(20, 100);
    u_sense.tvalid_pct = rng.range(40, 100);
    u_sense.sense_min = rng.range(200, 800);
    u_sense.sense_max = u_sense.sense_min + rng.range(0, 2000);
    u_sense.noisy_status = 1'b1;
    u_axil.ready_pct = rng.range(40, 100);
  endtask

  // Random mix at up to 64 jobs in flight
  // Abort of one job after a delay, from a process of its own
  task automatic abort_later(tb_job job, int delay);
    /* verilator no_inline_task */
    fork
      begin
        repeat (delay) @(posedge clk);
        if (!job.completed) abort_tag(job);
      end
    join_none
  endtask

  // Single and double-bit flips, armed again each time the last one was taken. Double-bit
  // flips go only into the engine memories and the output buffer: a soft slot error
  // repeats senses that the sequencer checks as they are issued, and the mix has no stripe.
  // A request that no write has taken after three looks is withdrawn, and IRQ_STATUS[5]
  // then tells whether a write took it in the meantime.
  int flips_armed;
  int doubles_armed;
  int flips_withdrawn;
  int flip_memory;
  int flip_looks;
  bit flip_double;
  bit flip_pending;

  function automatic void withdraw_flip();
    flips_withdrawn++;
    if (!flip_double) return;
    for (int i = doubles_open.size() - 1; i >= 0; i--) begin
      if (doubles_open[i] == flip_memory) begin
        doubles_open.delete(i);
        return;
      end
    end
  endfunction

  // The armed request is withdrawn if still armed, and its flip counted if a write took it
  task automatic retire_flip();
    /* verilator no_inline_task */
    logic [31:0] value;
    bit taken;
    reg_read(REG_ERR_INJECT, value);
    taken = !value[0] && !value[InjectMissedBit];
    if (value[0]) begin
      disarm_inject();
      reg_read(CL_REG_IRQ_STATUS, value);
      taken = value[5];
    end
    if (!taken) withdraw_flip();
    else if (flip_double) doubles_taken++;
    else expect_mem_corrected[flip_memory]++;
    flip_pending = 1'b0;
  endtask

  task automatic random_flip(bit singles_only = 1'b0, bit with_xor = 1'b0);
    /* verilator no_inline_task */
    logic [31:0] value;
    if (flip_pending) begin
      reg_read(REG_ERR_INJECT, value);
      if (value[0] && ++flip_looks < 3) return;
      retire_flip();
      reg_write(CL_REG_IRQ_STATUS, 32'h20);
    end
    flip_looks = 0;
    flip_memory = rng.range(0, with_xor ? int'(CL_MEM_XOR) : int'(CL_MEM_OUT));
    flip_double = !singles_only && flip_memory != int'(CL_MEM_SOFT) && rng.chance(30);
    arm_inject(flip_memory, rng.range(0, 1), flip_double, rng.chance(30), rng.range(0, 1));
    flips_armed++;
    flip_pending = 1'b1;
    if (flip_double) begin
      doubles_armed++;
      doubles_open.push_back(flip_memory);
    end
  endtask

  // Random soft and sweep steps, retry limits, lengths and tables, hard LLR tables and
  // history entries
  task automatic random_tables();
    /* verilator no_inline_task */
    set_steps(rng.range(2, 6), rng.range(2, 6));
    set_retry_limit(rng.range(2, 8));
    set_retry_length(rng.range(2, 8), rng.range(2, 8), rng.range(2, 8));
    /* verilator unroll_disable */
    for (int t = 0; t < CL_PAGE_TYPES; t++) begin
      /* verilator unroll_disable */
      for (int e = 0; e < cfg_retry_length[t]; e++) begin
        byte vector[CL_LEVELS];
        case (rng.range(0, 3))
          0: scaled_vector(t, 0, 1, vector);
          1: scaled_vector(t, -1, 2, vector);
          2: scaled_vector(t, 3, 4, vector);
          default: scaled_vector(t, 1, 1, vector);
        endcase
        set_retry_entry(t, e, vector);
      end
    end
    /* verilator unroll_disable */
    for (int i = 0; i < 4; i++) begin
      int values[8];
      int magnitude;
      magnitude = rng.range(2, 7);
      for (int k = 0; k < 8; k++) values[k] = (k < 4) ? magnitude : -magnitude;
      set_llr(rng.range(0, CL_DIES - 1), rng.range(0, 2), 0, values);
    end
    /* verilator unroll_disable */
    for (int i = 0; i < 32; i++) set_history(rng.range(0, CL_HISTORY_GROUPS - 1), rng.range(0, 2), rng.range(0, 31));
  endtask

  // One job of the random mix, about one in seven on a stressed wordline with any steps;
  // fault_pct of the others get one fault on an early sense, a load, data out or the
  // descriptor
  task automatic random_job(output tb_job job, input int fault_pct = 5);
    /* verilator no_inline_task */
    int pick;
    int mask;
    cw_kind_e kind;
    bit aged;
    bit stressed;
    pick = rng.range(0, 99);
    kind = CW_NORMAL;
    aged = 1'b0;
    stressed = 1'b0;
    mask = MaskHard;
    if (pick < 40) begin
      mask = rng.chance(70) ? MaskHard : (MaskHard | MaskRetry);
    end else if (pick < 70) begin
      aged = 1'b1;
      mask = rng.chance(60) ? (MaskHard | MaskRetry) : MaskRetry;
    end else if (pick < 76) begin
      kind = CW_ERASED;
      mask = rng.chance(50) ? (MaskHard | MaskRetry) : MaskRetry;
    end else if (pick < 82) begin
      kind = CW_BAD_CRC;
      mask = rng.chance(50) ? MaskHard : (MaskHard | MaskRetry);
    end else if (pick < 86) begin
      // Every later step, on wordlines with retention or read-disturb shifts
      stressed = 1'b1;
      mask = rng.chance(40) ? (MaskHard | MaskRetry | MaskValley | MaskSoft2 | MaskSoft3)
                            : int'(rng.range(1, 31));
      if (rng.chance(10)) kind = CW_BAD_CRC;
    end else begin
      aged = rng.chance(50);
      mask = MaskHard | MaskRetry;
    end
    if (stressed) begin
      if (rng.chance(60)) new_stressed_job(job, mask, kind, real'(rng.range(120, 300)), 0.0);
      else new_stressed_job(job, mask, kind, real'(rng.range(0, 100)), real'(rng.range(500, 750)));
    end else begin
      new_job(job, mask, kind, aged);
    end
    if (stressed && rng.chance(25)) begin
      int n;
      n = rng.range(0, 30);
      case (rng.range(0, 4))
        0: add_sense_fault(job, n, sense_fault_e'(rng.range(int'(SENSE_FAIL_FIRST), int'(SENSE_LONG))));
        1: job.stage_error_mask[n] = 1'b1;
        2: job.load_error_mask[n] = 1'b1;
        3: add_sense_fault(job, n, SENSE_DUPLICATE);
        default: job.out_write_error = 1'b1;
      endcase
    end else if (rng.chance(fault_pct)) begin
      case (rng.range(0, 5))
        0: add_sense_fault(job, rng.range(0, 2), sense_fault_e'(rng.range(int'(SENSE_FAIL_FIRST), int'(SENSE_LONG))));
        1: job.stage_error_mask[rng.range(0, 2)] = 1'b1;
        2: job.load_error_mask[rng.range(0, 2)] = 1'b1;
        3: job.hard_load_error = 1'b1;
        4: job.out_write_error = 1'b1;
        default: job.words[0][22 + rng.range(0, 9)] = 1'b1;
      endcase
    end
  endtask

  task automatic test_random(bit stops = 1'b0);
    /* verilator no_inline_task */
    int total;
    int max_live;
    int prefill;
    total = (job_scale > 0) ? job_scale : (stops ? 200 : 300);
    max_live = 112;
    cycle_budget = scaled_budget(20_000 + (stops ? 2_700 : 4_500) * longint'(total));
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
    log_internal_free = stops;
    // A flip in a decode that is stopped or not delivered may never be read
    mem_corrected_loose = stops;

    // The first 64 descriptors are posted with fetching off, so all contexts start at once
    prefill = (total < RING_ENTRIES) ? total : RING_ENTRIES;
    reg_write(CL_REG_CTRL, 32'h0);
    /* verilator unroll_disable */
    for (int i = 0; i < total; i++) begin
      tb_job job;
      if (i == prefill) reg_write(CL_REG_CTRL, 32'h1);
      while (live_count >= max_live) @(posedge clk);
      // Stops: a short watchdog over the middle third, single-bit flips throughout
      if (stops && i == total / 3) reg_write(CL_REG_WATCHDOG, 32'd3);
      if (stops && i == 2 * total / 3) reg_write(CL_REG_WATCHDOG, 32'd0);
      if (stops && i % 8 == 0) random_flip();
      random_job(job);
      // Any job may be stopped once stops are on; a stopped job is checked against the run
      // of the model without the stop (step reached, senses issued, nothing delivered)
      if (stops) begin
        job.race = 1'b1;
        job.race_loose = 1'b1;
        job.race_any_stop = 1'b1;
        expect_stop(job, CL_STATUS_ABORTED, ABORT_AT_DECODE, 0);
      end
      launch(job);
      if (stops && rng.chance(10)) abort_later(job, rng.range(0, 20000));
    end
    if (prefill == total) reg_write(CL_REG_CTRL, 32'h1);
    wait_done("random");
    // Flips taken by no completed job were overwritten before a read, or read by a stopped job
    foreach (doubles_open[i]) double_slack(doubles_open[i]);
    doubles_open.delete();
    if (stops) begin
      retire_flip();
      $display("random: %0d flips armed, %0d of them double-bit, %0d withdrawn untaken; %0d double-bit flips taken, %0d matched to a restarted job, %0d to a stopped one",
               flips_armed, doubles_armed, flips_withdrawn, doubles_taken, doubles_found,
               doubles_stopped);
    end
    u_sense.release_stale();
    while (!u_sense.stream_idle()) @(posedge clk);
    repeat (2000) @(posedge clk);
    stop_reader();
    check_counters(1'b1);
  endtask

  // Reset in the middle of traffic, then an access right at the release
  task automatic test_reset_mid();
    /* verilator no_inline_task */
    tb_job job;
    tb_job stuck[$];
    int first_batch;
    int second_batch;
    logic [31:0] value;
    logic [1:0] resp;
    bit ok;
    int group;
    first_batch = (job_scale > 0) ? job_scale : 24;
    second_batch = first_batch * 2 / 3;
    cycle_budget = scaled_budget(20_000 + 3_500 * longint'(first_batch));
    reset_dut();
    configure(8);
    start_reader();
    tune_retry_vectors();
    set_retry_length(4, 4, 4);
    set_retry_limit(4);
    for (int t = 0; t < CL_PAGE_TYPES; t++) load_retry_table(t, 4, 1);

    // Two jobs whose sense is never answered stay active
    /* verilator unroll_disable */
    for (int i = 0; i < 2; i++) begin
      new_job(job, MaskRetry, CW_NORMAL, 1'b1);
      add_sense_fault(job, 0, SENSE_WITHHOLD);
      launch(job);
      stuck.push_back(job);
    end
    /* verilator unroll_disable */
    for (int i = 0; i < first_batch; i++) begin
      new_job(job, rng.chance(50) ? MaskHard : MaskRetry, CW_NORMAL, rng.chance(50));
      launch(job);
    end
    while (live_count > 2) @(posedge clk);
    repeat (2000) @(posedge clk);
    reg_read(CL_REG_STATUS, value);
    void'(tb_check_eq(value[6:0], 2, "STATUS active jobs with two senses withheld"));
    void'(tb_check_eq(value[16], 0, "STATUS idle with two senses withheld"));

    // More traffic, then reset while it runs
    group = free_group(1);
    set_history(group, 1, 7);
    set_llr(9, 1, 0, '{3, 3, 3, 3, -3, -3, -3, -3});
    /* verilator unroll_disable */
    for (int i = 0; i < second_batch; i++) begin
      new_job(job, MaskHard | MaskRetry, CW_NORMAL, rng.chance(50));
      launch(job);
    end
    repeat (rng.range(1500, 4000)) @(posedge clk);
    stop_reader();
    if (u_sense.outstanding() == 0 && u_mem.idle()) tb_note("reset_mid: no traffic in flight at reset");
    // An abort of a job whose sense is withheld is still going on when reset comes
    abort_tag(stuck[0]);
    assert_reset();
    repeat (3) @(posedge clk);
    scoreboard_reset();
    shadow_reset();
    // A sense response waits at the port when the reset ends; the monitor checks that
    // tready stays low through the first cycle after the release. It is sent only when the
    // model may send spurious responses, so its share is raised for this one.
    u_sense.spurious_pct = 100;
    u_sense.inject_spurious(1);
    release_reset();

    // Access from the first moment after the release; the monitor checks the ports stay quiet
    regbus::write_raw(CL_REG_IRQ_MASK, 32'h5, 4'hF, 1'b1, resp, ok);
    void'(tb_check(ok && resp == RESP_OKAY, $sformatf("IRQ_MASK write at reset release: ok %0b bresp %0d", ok,
                                                      resp)));
    regbus::read_raw(CL_REG_IRQ_MASK, 1'b1, value, resp, ok);
    void'(tb_check(ok && resp == RESP_OKAY && value == 32'h5,
                   $sformatf("IRQ_MASK read after reset release: ok %0b rresp %0d value 0x%08h", ok, resp, value)));

    // State cleared by the reset
    regbus::read_check(CL_REG_DESC_HEAD, 0, 32'hFFFF_FFFF, "DESC_HEAD after reset");
    regbus::read_check(CL_REG_DESC_TAIL, 0, 32'hFFFF_FFFF, "DESC_TAIL after reset");
    regbus::read_check(CL_REG_CPL_HEAD, 0, 32'hFFFF_FFFF, "CPL_HEAD after reset");
    regbus::read_check(CL_REG_CPL_TAIL, 0, 32'hFFFF_FFFF, "CPL_TAIL after reset");
    regbus::read_check(CL_REG_JOBS_DONE, 0, 32'hFFFF_FFFF, "JOBS_DONE after reset");
    regbus::read_check(CL_REG_ERRLOG_COUNT, 0, 32'hFFFF_FFFF, "ERRLOG_COUNT after reset");
    regbus::read_check(CL_REG_STATUS, 0, '1, "STATUS after reset");
    regbus::read_check(CL_REG_CTRL, 0, 32'hFFFF_FFFF, "CTRL after reset");
    regbus::read_check(CL_REG_ITER_LIMIT, 20, 32'hFFFF_FFFF, "ITER_LIMIT after reset");
    regbus::read_check(history_addr(group, 1), 0, 32'hFFFF_FFFF, "HISTORY after reset");
    regbus::read_check(retry_addr(1, 1, 0), 0, 32'hFFFF_FFFF, "RETRY_TABLE after reset");
    regbus::read_check(llr_addr(9, 1, 0), CL_LLR_DEFAULT_HARD, 32'hFFFF_FFFF, "LLR_TABLE after reset");

    // Traffic resumes
    configure(8);
    start_reader();
    set_retry_length(4, 4, 4);
    set_retry_limit(4);
    for (int t = 0; t < CL_PAGE_TYPES; t++) load_retry_table(t, 4, 1);
    /* verilator unroll_disable */
    for (int i = 0; i < second_batch; i++) begin
      new_job(job, rng.chance(50) ? MaskHard : (MaskHard | MaskRetry), CW_NORMAL, rng.chance(50));
      launch(job);
    end
    wait_done("reset_mid after reset");
    /* verilator unroll_disable */
    foreach (stuck[i]) void'(tb_check(stuck[i].abandoned && !stuck[i].completed,
                                      {stuck[i].describe(), " with a withheld sense completed"}));
    stop_reader();
    check_counters(1'b1);
  endtask

  // Register reset values, field masks, refusals and the error log
  task automatic refuse(logic [15:0] addr, logic [31:0] data, int bit_index, string what);
    /* verilator no_inline_task */
    logic [31:0] value;
    reg_write(addr, data);
    refused_writes++;
    expect_refusal_log(addr);
    // The refusal holds off the next access until its entry has left the holding register
    reg_read(CL_REG_ERRLOG_COUNT, value);
    void'(tb_check_eq(value, log_expected_left(), $sformatf("ERRLOG_COUNT right after %s", what)));
    reg_read(CL_REG_REG_ERROR, value);
    void'(tb_check(value[bit_index], $sformatf("REG_ERROR[%0d] after %s (REG_ERROR 0x%08h)", bit_index, what,
                                               value)));
    reg_read(CL_REG_IRQ_STATUS, value);
    void'(tb_check(value[CL_IRQ_REG_ERROR_BIT], $sformatf("IRQ_STATUS.REG_ERROR after %s", what)));
    reg_write(CL_REG_REG_ERROR, 32'h1 << bit_index);
    reg_read(CL_REG_REG_ERROR, value);
    void'(tb_check_eq(value, 0, $sformatf("REG_ERROR after clearing bit %0d", bit_index)));
  endtask

  task automatic test_regs();
    /* verilator no_inline_task */
    logic [31:0] value;
    logic [31:0] build;
    cycle_budget = scaled_budget(9_000);
    reset_dut();
    log_exact = 1'b1;

    // Reset values
    build = '0;
    build[15:0] = 16'(CL_Z);
    build[16] = CL_XOR_EN;
    build[17] = CL_HISTORY_EN;
    regbus::read_check(CL_REG_ID, CL_REG_ID_VALUE, '1, "ID");
    regbus::read_check(CL_REG_BUILD, build, '1, "BUILD");
    regbus::read_check(REG_RELEASE, 32'h0000_0100, '1, "RELEASE 1.0");
    regbus::read_check(CL_REG_CTRL, 0, '1, "CTRL reset");
    regbus::read_check(CL_REG_STATUS, 0, '1, "STATUS reset");
    regbus::read_check(CL_REG_IRQ_STATUS, 0, '1, "IRQ_STATUS reset");
    regbus::read_check(CL_REG_IRQ_MASK, 0, '1, "IRQ_MASK reset");
    regbus::read_check(CL_REG_REG_ERROR, 0, '1, "REG_ERROR reset");
    regbus::read_check(CL_REG_DESC_HEAD, 0, '1, "DESC_HEAD reset");
    regbus::read_check(CL_REG_DESC_TAIL, 0, '1, "DESC_TAIL reset");
    regbus::read_check(CL_REG_CPL_HEAD, 0, '1, "CPL_HEAD reset");
    regbus::read_check(CL_REG_CPL_TAIL, 0, '1, "CPL_TAIL reset");
    regbus::read_check(CL_REG_STAGING_BASE, 0, '1, "STAGING_BASE reset");
    regbus::read_check(CL_REG_ERASED_THRESHOLD, 256, '1, "ERASED_THRESHOLD reset");
    regbus::read_check(CL_REG_RETRY_LIMIT, 8, '1, "RETRY_LIMIT reset");
    regbus::read_check(CL_REG_ITER_LIMIT, 20, '1, "ITER_LIMIT reset");
    regbus::read_check(CL_REG_STEPS, 32'h0204, '1, "STEPS reset");
    regbus::read_check(CL_REG_RESTART_LIMIT, 2, '1, "RESTART_LIMIT reset");
    regbus::read_check(CL_REG_WATCHDOG, 0, '1, "WATCHDOG reset");
    regbus::read_check(CL_REG_RETRY_LENGTH, 32'h0001_0101, '1, "RETRY_LENGTH reset");
    regbus::read_check(CL_REG_JOBS_DONE, 0, '1, "JOBS_DONE reset");
    regbus::read_check(CL_REG_MISCORRECTIONS, 0, '1, "MISCORRECTIONS reset");
    regbus::read_check(CL_REG_SENSE_ERRORS, 0, '1, "SENSE_ERRORS reset");
    regbus::read_check(CL_REG_AXI_ERRORS, 0, '1, "AXI_ERRORS reset");
    regbus::read_check(CL_REG_DECODES, 0, '1, "DECODES reset");
    regbus::read_check(CL_REG_STALL_CYCLES, 0, '1, "STALL_CYCLES reset");
    regbus::read_check(CL_REG_ERRLOG_COUNT, 0, '1, "ERRLOG_COUNT reset");
    regbus::read_check(CL_REG_ERRLOG_DATA, 0, '1, "ERRLOG_DATA reset");
    regbus::read_check(REG_ABORT, 0, '1, "ABORT reads zero");
    regbus::read_check(REG_ERR_INJECT, 0, '1, "ERR_INJECT reset");
    regbus::read_check(REG_TIMEOUTS, 0, '1, "TIMEOUTS reset");
    regbus::read_check(REG_ABORTS, 0, '1, "ABORTS reset");
    regbus::read_check(REG_CORRECTED_BITS, 0, '1, "CORRECTED_BITS reset");
    regbus::read_check(REG_RESTARTS, 0, '1, "RESTARTS reset");
    /* verilator unroll_disable */
    for (int i = 0; i < 6; i++)
      regbus::read_check(REG_DELIVERED_STEP + 16'(4 * i), 0, '1, $sformatf("DELIVERED_STEP %0d reset", i));
    /* verilator unroll_disable */
    for (int m = 0; m < int'(CL_MEMS); m++) begin
      regbus::read_check(REG_MEM_CORRECTED + 16'(4 * m), 0, '1, $sformatf("MEM_CORRECTED %0d reset", m));
      regbus::read_check(REG_MEM_UNCORRECTED + 16'(4 * m), 0, '1, $sformatf("MEM_UNCORRECTED %0d reset", m));
    end

    // Watchdog and restart limit fields, the error injection fields (ARM held while
    // nothing takes the flip), an abort of a tag that no job has
    reg_write(CL_REG_WATCHDOG, 32'hFFFF_FFFF);
    regbus::read_check(CL_REG_WATCHDOG, 32'h00FF_FFFF, '1, "WATCHDOG field");
    reg_write(CL_REG_WATCHDOG, 32'd0);
    reg_write(CL_REG_RESTART_LIMIT, 32'hFFFF_FFFF);
    regbus::read_check(CL_REG_RESTART_LIMIT, 32'h3, '1, "RESTART_LIMIT field");
    reg_write(CL_REG_RESTART_LIMIT, 32'd2);
    reg_write(REG_ERR_INJECT, 32'h0000_137D);
    regbus::read_check(REG_ERR_INJECT, 32'h0000_137D, '1, "ERR_INJECT armed");
    reg_write(REG_ERR_INJECT, 32'h0000_0000);
    regbus::read_check(REG_ERR_INJECT, 32'h0000_0000, '1, "ERR_INJECT withdrawn");
    refuse(REG_ERR_INJECT, 32'h0000_1401, 4, "ERR_INJECT at iteration 20");
    regbus::read_check(REG_ERR_INJECT, 32'h0000_0000, '1, "ERR_INJECT after a refused write");
    if (!CL_XOR_EN) refuse(REG_ERR_INJECT, 32'h0000_000F, 4, "ERR_INJECT into XOR without XOR");
    reg_write(REG_ABORT, 32'h0000_BEEF);
    regbus::read_check(CL_REG_REG_ERROR, 0, '1, "REG_ERROR after an abort of an unknown tag");
    /* verilator unroll_disable */
    for (int i = 0; i < 6; i++) begin
      int t;
      int e;
      t = (i == 5) ? 2 : rng.range(0, 2);
      e = (i == 5) ? 31 : rng.range(0, 31);
      regbus::read_check(retry_addr(t, e, 0), 0, '1, $sformatf("RETRY_TABLE type %0d entry %0d word 0 reset", t, e));
      regbus::read_check(retry_addr(t, e, 1), 0, '1, $sformatf("RETRY_TABLE type %0d entry %0d word 1 reset", t, e));
    end
    /* verilator unroll_disable */
    for (int i = 0; i < 9; i++) begin
      int d;
      int t;
      d = (i == 8) ? 63 : rng.range(0, CL_DIES - 1);
      t = (i == 8) ? 2 : rng.range(0, 2);
      regbus::read_check(llr_addr(d, t, i % 3), cl_llr_default(cl_llr_mode_e'(i % 3)), '1,
                        $sformatf("LLR_TABLE die %0d type %0d mode %0d reset", d, t, i % 3));
    end
    regbus::read_check(history_addr(0, 0), 0, '1, "HISTORY first reset");
    regbus::read_check(history_addr(255, 2), 0, '1, "HISTORY last reset");

    // Field masks
    reg_write(CL_REG_CTRL, '1);
    regbus::read_check(CL_REG_CTRL, 32'h1, '1, "CTRL after writing ones");
    reg_write(CL_REG_CTRL, 0);
    reg_write(CL_REG_STAGING_BASE, '1);
    regbus::read_check(CL_REG_STAGING_BASE, 32'hFFFF_FFE0, '1, "STAGING_BASE after writing ones");
    reg_write(CL_REG_ERASED_THRESHOLD, '1);
    regbus::read_check(CL_REG_ERASED_THRESHOLD, 32'hFFFF, '1, "ERASED_THRESHOLD after writing ones");
    reg_write(CL_REG_STEPS, '1);
    regbus::read_check(CL_REG_STEPS, 32'hFFFF, '1, "STEPS after writing ones");
    reg_write(CL_REG_RESTART_LIMIT, '1);
    regbus::read_check(CL_REG_RESTART_LIMIT, 32'h3, '1, "RESTART_LIMIT after writing ones");
    reg_write(CL_REG_WATCHDOG, '1);
    regbus::read_check(CL_REG_WATCHDOG, 32'hFF_FFFF, '1, "WATCHDOG after writing ones");
    reg_write(CL_REG_WATCHDOG, 0);
    reg_write(CL_REG_IRQ_MASK, '1);
    regbus::read_check(CL_REG_IRQ_MASK, 32'h3F, '1, "IRQ_MASK after writing ones");
    reg_write(CL_REG_IRQ_MASK, 0);

    // Range refusals
    reg_write(CL_REG_RETRY_LIMIT, 1);
    regbus::read_check(CL_REG_RETRY_LIMIT, 1, '1, "RETRY_LIMIT 1");
    reg_write(CL_REG_RETRY_LIMIT, 32);
    regbus::read_check(CL_REG_RETRY_LIMIT, 32, '1, "RETRY_LIMIT 32");
    refuse(CL_REG_RETRY_LIMIT, 0, CL_REG_ERROR_CONFIG_BIT, "RETRY_LIMIT 0");
    refuse(CL_REG_RETRY_LIMIT, 33, CL_REG_ERROR_CONFIG_BIT, "RETRY_LIMIT 33");
    regbus::read_check(CL_REG_RETRY_LIMIT, 32, '1, "RETRY_LIMIT after refusals");
    reg_write(CL_REG_ITER_LIMIT, 1);
    regbus::read_check(CL_REG_ITER_LIMIT, 1, '1, "ITER_LIMIT 1");
    reg_write(CL_REG_ITER_LIMIT, 20);
    refuse(CL_REG_ITER_LIMIT, 0, CL_REG_ERROR_CONFIG_BIT, "ITER_LIMIT 0");
    refuse(CL_REG_ITER_LIMIT, 21, CL_REG_ERROR_CONFIG_BIT, "ITER_LIMIT 21");
    regbus::read_check(CL_REG_ITER_LIMIT, 20, '1, "ITER_LIMIT after refusals");
    reg_write(CL_REG_RETRY_LENGTH, 32'h0020_0111);
    regbus::read_check(CL_REG_RETRY_LENGTH, 32'h0020_0111, '1, "RETRY_LENGTH 17, 1, 32");
    refuse(CL_REG_RETRY_LENGTH, 32'h0005_0500, CL_REG_ERROR_CONFIG_BIT, "RETRY_LENGTH lower 0");
    refuse(CL_REG_RETRY_LENGTH, 32'h0005_2105, CL_REG_ERROR_CONFIG_BIT, "RETRY_LENGTH middle 33");
    refuse(CL_REG_RETRY_LENGTH, 32'h0000_0505, CL_REG_ERROR_CONFIG_BIT, "RETRY_LENGTH upper 0");
    regbus::read_check(CL_REG_RETRY_LENGTH, 32'h0020_0111, '1, "RETRY_LENGTH after refusals");

    // Read-only registers ignore writes
    regbus::write_expect(CL_REG_ID, 32'h1234_5678, 4'hF, RESP_OKAY);
    regbus::read_check(CL_REG_ID, CL_REG_ID_VALUE, '1, "ID after a write");
    regbus::write_expect(REG_RELEASE, '1, 4'hF, RESP_OKAY);
    regbus::read_check(REG_RELEASE, 32'h0000_0100, '1, "RELEASE after a write");
    regbus::write_expect(CL_REG_CPL_TAIL, 32'h7, 4'hF, RESP_OKAY);
    regbus::read_check(CL_REG_CPL_TAIL, 0, '1, "CPL_TAIL after a write");
    regbus::write_expect(CL_REG_DESC_HEAD, 32'h7, 4'hF, RESP_OKAY);
    regbus::read_check(CL_REG_DESC_HEAD, 0, '1, "DESC_HEAD after a write");
    regbus::write_expect(CL_REG_JOBS_DONE, 32'h7, 4'hF, RESP_OKAY);
    regbus::read_check(CL_REG_JOBS_DONE, 0, '1, "JOBS_DONE after a write");

    // Partial writes and unmapped addresses
    regbus::write_expect(CL_REG_IRQ_MASK, 32'h7, 4'b0011, RESP_SLVERR);
    regbus::write_expect(CL_REG_IRQ_MASK, 32'h7, 4'b1110, RESP_SLVERR);
    regbus::read_check(CL_REG_IRQ_MASK, 0, '1, "IRQ_MASK after partial writes");
    regbus::write_expect(llr_addr(3, 0, 0), 32'h1111_1111, 4'b0001, RESP_SLVERR);
    regbus::read_check(llr_addr(3, 0, 0), CL_LLR_DEFAULT_HARD, '1, "LLR_TABLE after a partial write");
    /* verilator unroll_disable */
    for (int i = 0; i < 9; i++) begin
      logic [15:0] unmapped[9];
      unmapped = '{16'h0068, 16'h0030, 16'h00B0, 16'h0118, 16'h2300, 16'h3900, 16'h4C00, 16'h8000, 16'hFFFC};
      regbus::write_expect(unmapped[i], '1, 4'hF, RESP_SLVERR);
      regbus::read_expect(unmapped[i], value, RESP_SLVERR);
    end

    // LLR table
    reg_write(llr_addr(5, 1, 0), 32'h9ABC_7654);
    regbus::read_check(llr_addr(5, 1, 0), 32'h9ABC_7654, '1, "LLR_TABLE written");
    refuse(llr_addr(5, 1, 0), 32'h0000_8000, CL_REG_ERROR_LLR_TABLE_BIT, "LLR_TABLE with -8");
    regbus::read_check(llr_addr(5, 1, 0), 32'h9ABC_7654, '1, "LLR_TABLE after a refused write");
    refuse(llr_addr(63, 2, 2), 32'h8000_0000, CL_REG_ERROR_LLR_TABLE_BIT, "LLR_TABLE last word with -8");
    regbus::read_check(llr_addr(63, 2, 2), CL_LLR_DEFAULT_SOFT3, '1, "LLR_TABLE last word after a refused write");

    // Retry table: word 0 waits for word 1 of the same entry
    reg_write(retry_addr(2, 7, 0), 32'h0403_0201);
    regbus::read_check(retry_addr(2, 7, 0), 0, '1, "RETRY_TABLE word 0 held until word 1");
    reg_write(retry_addr(2, 7, 1), 32'hFF07_0605);
    regbus::read_check(retry_addr(2, 7, 0), 32'h0403_0201, '1, "RETRY_TABLE word 0 after word 1");
    regbus::read_check(retry_addr(2, 7, 1), 32'h0007_0605, '1, "RETRY_TABLE word 1 ([31:24] read zero)");
    reg_write(retry_addr(0, 3, 1), 32'h000A_0B0C);
    regbus::read_check(retry_addr(0, 3, 1), 32'h000A_0B0C, '1, "RETRY_TABLE word 1 alone");
    regbus::read_check(retry_addr(0, 3, 0), 0, '1, "RETRY_TABLE word 0 untouched by word 1 alone");

    // History
    reg_write(history_addr(17, 1), '1);
    regbus::read_check(history_addr(17, 1), CL_HISTORY_EN ? 32'h1F : 32'h0, '1, "HISTORY after writing ones");
    regbus::read_check(history_addr(17, 0), 0, '1, "HISTORY neighbour untouched");

    // Descriptor ring ownership and pointer refusals; CTRL.ENABLE stays low
    reg_write(CL_REG_DESC_RING + 16'(32 * 10 + 12), 32'hCAFE_0010);
    reg_write(CL_REG_DESC_TAIL, 5);
    regbus::read_check(CL_REG_DESC_TAIL, 5, '1, "DESC_TAIL 5");
    refuse(CL_REG_DESC_RING + 16'(32 * 2 + 12), 32'hDEAD_0002, CL_REG_ERROR_DESC_ENTRY_BIT,
           "write to an owned descriptor entry");
    reg_write(CL_REG_DESC_RING + 16'(32 * 5 + 12), 32'hCAFE_0005);
    regbus::read_check(CL_REG_DESC_RING + 16'(32 * 5 + 12), 32'hCAFE_0005, '1, "descriptor entry at the tail");
    regbus::read_check(CL_REG_DESC_RING + 16'(32 * 10 + 12), 32'hCAFE_0010, '1, "descriptor entry past the tail");
    refuse(CL_REG_DESC_TAIL, 3, CL_REG_ERROR_DESC_TAIL_BIT, "DESC_TAIL that shrinks the ring");
    regbus::read_check(CL_REG_DESC_TAIL, 5, '1, "DESC_TAIL after a refused shrink");
    reg_write(CL_REG_DESC_TAIL, 64);
    regbus::read_check(CL_REG_DESC_TAIL, 64, '1, "DESC_TAIL with 64 entries");
    refuse(CL_REG_DESC_TAIL, 65, CL_REG_ERROR_DESC_TAIL_BIT, "DESC_TAIL above 64 entries");
    regbus::read_check(CL_REG_DESC_TAIL, 64, '1, "DESC_TAIL after a refused overfill");
    refuse(CL_REG_DESC_RING + 16'(32 * 10 + 12), 32'hDEAD_0010, CL_REG_ERROR_DESC_ENTRY_BIT,
           "write to a descriptor entry of a full ring");
    regbus::read_check(CL_REG_DESC_RING + 16'(32 * 10 + 12), 32'hCAFE_0010, '1, "owned descriptor entry unchanged");
    reg_write(CL_REG_CPL_HEAD, 0);
    refuse(CL_REG_CPL_HEAD, 1, CL_REG_ERROR_CPL_HEAD_BIT, "CPL_HEAD past CPL_TAIL");
    refuse(CL_REG_CPL_HEAD, 100, CL_REG_ERROR_CPL_HEAD_BIT, "CPL_HEAD far past CPL_TAIL");
    regbus::read_check(CL_REG_CPL_HEAD, 0, '1, "CPL_HEAD after refusals");

    // REG_ERROR interrupt
    reg_write(CL_REG_IRQ_MASK, 32'h1 << CL_IRQ_REG_ERROR_BIT);
    refused_writes++;
    reg_write(CL_REG_ITER_LIMIT, 0);
    expect_refusal_log(CL_REG_ITER_LIMIT);
    repeat (8) @(posedge clk);
    void'(tb_check_eq(irq, 1, "irq_o with REG_ERROR set and enabled"));
    reg_write(CL_REG_REG_ERROR, '1);
    repeat (8) @(posedge clk);
    void'(tb_check_eq(irq, 0, "irq_o after clearing REG_ERROR"));
    regbus::read_check(CL_REG_IRQ_STATUS, 0, 32'h4, "IRQ_STATUS.REG_ERROR after clearing");

    // Every refusal is in the error log in the order of the writes, with its address, and
    // the log is level-signalled
    reg_write(CL_REG_IRQ_MASK, 32'h1 << CL_IRQ_ERRLOG_BIT);
    repeat (8) @(posedge clk);
    void'(tb_check_eq(irq, 1, "irq_o with the error log not empty"));
    reg_read(CL_REG_ERRLOG_COUNT, value);
    void'(tb_check_eq(value, refused_writes, "ERRLOG_COUNT after the refusals"));
    /* verilator unroll_disable */
    for (int i = 0; i < refused_writes; i++) begin
      reg_read(CL_REG_ERRLOG_DATA, value);
      take_log_entry(value, $sformatf("register refusal %0d", i));
    end
    void'(tb_check_eq(log_expected_left(), 0, "refusals not found in the error log"));
    regbus::read_check(CL_REG_ERRLOG_DATA, 0, '1, "ERRLOG_DATA of an empty log");
    repeat (8) @(posedge clk);
    void'(tb_check_eq(irq, 0, "irq_o with the error log empty"));

    // Overflow: each refusal goes to another LLR word, so the entries kept show that the
    // first 64 were written and the rest dropped. A refusal holds off the next access until
    // its entry is written or dropped, so the read right after it already counts it.
    /* verilator unroll_disable */
    for (int i = 0; i < CL_ERRLOG_ENTRIES + 6; i++) begin
      logic [15:0] addr;
      addr = llr_addr(i % CL_DIES, i / CL_DIES, 1);
      reg_write(addr, 32'h0008_0000);
      expect_refusal_log(addr);
      reg_read(CL_REG_ERRLOG_COUNT, value);
      void'(tb_check_eq(value, (i < CL_ERRLOG_ENTRIES) ? i + 1 : 32'h8000_0000 | CL_ERRLOG_ENTRIES,
                        $sformatf("ERRLOG_COUNT right after refusal %0d of the overflow", i)));
    end
    reg_write(CL_REG_REG_ERROR, '1);
    reg_read(CL_REG_ERRLOG_COUNT, value);
    void'(tb_check_eq(value[6:0], CL_ERRLOG_ENTRIES, "ERRLOG_COUNT when full"));
    void'(tb_check_eq(value[31], 1, "ERRLOG_COUNT overflow"));
    reg_write(CL_REG_ERRLOG_COUNT, 32'h7FFF_FFFF);
    regbus::read_check(CL_REG_ERRLOG_COUNT, 32'h8000_0000 | CL_ERRLOG_ENTRIES, '1,
                       "ERRLOG_COUNT after writing 0 to the overflow bit");
    reg_write(CL_REG_ERRLOG_COUNT, 32'h8000_0000);
    regbus::read_check(CL_REG_ERRLOG_COUNT, CL_ERRLOG_ENTRIES, '1, "ERRLOG_COUNT after clearing the overflow");

    // One more drop sets the bit again
    begin
      logic [15:0] addr;
      addr = llr_addr(7, 2, 2);
      reg_write(addr, 32'h8000_0000);
      expect_refusal_log(addr);
      regbus::read_check(CL_REG_ERRLOG_COUNT, 32'h8000_0000 | CL_ERRLOG_ENTRIES, '1,
                         "ERRLOG_COUNT right after a refusal into a full log");
    end
    reg_write(CL_REG_REG_ERROR, '1);
    reg_write(CL_REG_ERRLOG_COUNT, 32'h8000_0000);
    /* verilator unroll_disable */
    for (int i = 0; i < CL_ERRLOG_ENTRIES; i++) begin
      reg_read(CL_REG_ERRLOG_DATA, value);
      take_log_entry(value, $sformatf("entry %0d of the full log", i));
    end
    void'(tb_check_eq(log_expected_left(), 7, "refusals dropped from the full log"));
    foreach (log_expected[s]) log_expected[s].delete();
    regbus::read_check(CL_REG_ERRLOG_DATA, 0, '1, "ERRLOG_DATA once the full log is drained");
    regbus::read_check(CL_REG_ERRLOG_COUNT, 0, '1, "ERRLOG_COUNT after popping every entry");
    regbus::read_check(CL_REG_IRQ_STATUS, 0, '1, "IRQ_STATUS at the end");
    reg_write(CL_REG_IRQ_MASK, 0);
  endtask

  // Soft path setup: a retry table that does not follow the stress (zero and -1 on every
  // level), so HARD and RETRY fail on stressed wordlines and the later steps are reached
  task automatic soft_setup(int iter_limit);
    /* verilator no_inline_task */
    byte minus_one[CL_LEVELS];
    configure(iter_limit);
    foreach (minus_one[l]) minus_one[l] = -1;
    set_retry_length(2, 2, 2);
    set_retry_limit(2);
    for (int t = 0; t < CL_PAGE_TYPES; t++) set_retry_entry(t, 1, minus_one);
  endtask

  // A job on a wordline with its own retention and read-disturb shift
  task automatic new_stressed_job(output tb_job job, input int step_mask, input cw_kind_e kind,
                                  input real retention, input real disturb, input int page_type = -1);
    /* verilator no_inline_task */
    nand_addr_t address;
    int group;
    if (page_type < 0) page_type = rng.range(0, CL_PAGE_TYPES - 1);
    group = free_group(page_type);
    address = new_address(group, page_type, rng.range(0, 3));
    create_job(job, address, step_mask, kind, 1'b1, retention, disturb);
  endtask

  // Outcome wanted from the model when screening candidate jobs
  function automatic bit model_gives(tb_job job, int status, int step);
    return job.result[RES_STATUS] == status && job.result[RES_LAST_STEP] == step;
  endfunction

  // Stressed candidates until the model gives the wanted status and last step; the
  // candidates that do not are never launched
  task automatic find_job(output tb_job job, input int step_mask, input cw_kind_e kind,
                          input real retention, input real disturb, input int status,
                          input int step, input string scenario, input int other_step = -1);
    /* verilator no_inline_task */
    /* verilator unroll_disable */
    for (int attempt = 0; attempt < 40; attempt++) begin
      new_stressed_job(job, step_mask, kind, retention, disturb);
      expect_job(job);
      if (model_gives(job, status, step) || (other_step >= 0 && model_gives(job, status, other_step))) return;
    end
    $fatal(1, "setup of %s: no candidate in 40 gives %s at step %0d", scenario, status_name(status), step);
  endtask

  // Index of the job's sense with this role, counting occurrences from 0
  function automatic int sense_index(tb_job job, int role, int occurrence);
    int seen;
    seen = 0;
    for (int n = 0; n < job.result[RES_SENSES]; n++) begin
      if (int'(job.sense_roles[n]) == role) begin
        if (seen == occurrence) return n;
        seen++;
      end
    end
    return -1;
  endfunction

  function automatic string vector_text(tb_job job, int base);
    string text;
    text = "";
    for (int l = 0; l < CL_LEVELS; l++) text = {text, $sformatf(" %0d", job.result[base+l])};
    return text;
  endfunction

  // SOFT2 and SOFT3 deliver codewords that HARD and RETRY cannot correct
  task automatic test_soft();
    /* verilator no_inline_task */
    tb_job job;
    int full;
    full = MaskHard | MaskRetry | MaskSoft2 | MaskSoft3;
    cycle_budget = scaled_budget(140_000);
    reset_dut();
    soft_setup(12);
    start_reader();

    // Retention: SOFT2 delivers, and SOFT3 delivers after a SOFT2 decode failure
    /* verilator unroll_disable */
    for (int i = 0; i < 3; i++) begin
      find_job(job, full, CW_NORMAL, 170.0, 0.0, CL_STATUS_DELIVERED, CL_STEP_SOFT2, "soft SOFT2 on retention");
      launch(job);
    end
    /* verilator unroll_disable */
    for (int i = 0; i < 2; i++) begin
      find_job(job, full, CW_NORMAL, 185.0, 0.0, CL_STATUS_DELIVERED, CL_STEP_SOFT3, "soft SOFT3 on retention");
      if (sense_index(job, CL_ROLE_SOFT_CENTER, 1) >= 0)
        $fatal(1, "setup of soft: SOFT3 after a failed SOFT2 decode senses all five again");
      launch(job);
    end

    // Read disturb on the lower states
    find_job(job, full, CW_NORMAL, 0.0, 600.0, CL_STATUS_DELIVERED, CL_STEP_SOFT2, "soft SOFT2 on read disturb");
    launch(job);
    find_job(job, full, CW_NORMAL, 0.0, 700.0, CL_STATUS_DELIVERED, CL_STEP_SOFT3, "soft SOFT3 on read disturb");
    launch(job);

    // SOFT3 alone senses all five into a fresh slot; SOFT2 alone; a soft step after VALLEY
    find_job(job, MaskHard | MaskSoft3, CW_NORMAL, 185.0, 0.0, CL_STATUS_DELIVERED, CL_STEP_SOFT3,
             "soft SOFT3 without SOFT2");
    launch(job);
    find_job(job, MaskSoft2, CW_NORMAL, 170.0, 0.0, CL_STATUS_DELIVERED, CL_STEP_SOFT2, "soft SOFT2 alone");
    launch(job);
    find_job(job, MaskRetry | MaskValley | MaskSoft2 | MaskSoft3, CW_NORMAL, 250.0, 0.0, CL_STATUS_DELIVERED,
             CL_STEP_SOFT3, "soft step after VALLEY", CL_STEP_SOFT2);
    launch(job);

    wait_done("soft");
    stop_reader();
    check_counters(1'b1);
  endtask

  // VALLEY on shifted distributions: every sweep sense and the chosen vector against the model
  task automatic test_valley();
    /* verilator no_inline_task */
    tb_job job;
    tb_job valley_jobs[$];
    byte vector[CL_LEVELS];
    int group;
    cycle_budget = scaled_budget(210_000);
    reset_dut();
    soft_setup(12);
    set_steps(4, 6);
    set_retry_length(3, 3, 3);
    set_retry_limit(3);
    foreach (vector[l]) vector[l] = 2;
    for (int t = 0; t < CL_PAGE_TYPES; t++) set_retry_entry(t, 2, vector);
    start_reader();

    // The walk's smallest disparity picks the center, the sweep moves the vector and delivers
    /* verilator unroll_disable */
    for (int i = 0; i < 4; i++) begin
      find_job(job, MaskHard | MaskRetry | MaskValley, CW_NORMAL, 250.0, 0.0, CL_STATUS_DELIVERED,
               CL_STEP_VALLEY, "valley delivery");
      launch(job);
      valley_jobs.push_back(job);
    end

    // VALLEY without RETRY centers on the history entry
    new_stressed_job(job, MaskValley, CW_NORMAL, 250.0, 0.0);
    set_history(int'(job.address.block[11:4]), int'(job.address.page_type), 2);
    launch(job);
    valley_jobs.push_back(job);

    // A center near the top of the offset range saturates the sweep and the best vector. The
    // walks above read the retry table as they go, so it changes only once they are done.
    wait_done("valley deliveries");
    foreach (vector[l]) vector[l] = 8'sd124;
    set_retry_entry(1, 0, vector);
    new_stressed_job(job, MaskValley, CW_NORMAL, 0.0, 0.0, 1);
    group = int'(job.address.block[11:4]);
    set_history(group, 1, 0);
    launch(job);
    valley_jobs.push_back(job);

    // A search that picks the wrong side fails, and the soft steps center on its result;
    // the full ladder runs every step in order
    find_job(job, MaskRetry | MaskValley | MaskSoft2 | MaskSoft3, CW_NORMAL, 420.0, 0.0,
             CL_STATUS_UNCORRECTABLE, CL_STEP_SOFT3, "valley then soft");
    launch(job);
    valley_jobs.push_back(job);
    find_job(job, MaskHard | MaskRetry | MaskValley | MaskSoft2 | MaskSoft3, CW_NORMAL, 420.0, 0.0,
             CL_STATUS_UNCORRECTABLE, CL_STEP_SOFT3, "full ladder");
    if (sense_index(job, CL_ROLE_VALLEY_BASE, 0) < 0 || sense_index(job, CL_ROLE_SOFT_PLUS2, 0) < 0)
      $fatal(1, "setup of full ladder: the model skips a step");
    launch(job);
    valley_jobs.push_back(job);

    wait_done("valley");
    /* verilator unroll_disable */
    foreach (valley_jobs[i]) begin
      tb_job done_job;
      done_job = valley_jobs[i];
      tb_note($sformatf("%s: center%s best%s", done_job.describe(), vector_text(done_job, RES_VALLEY_CENTER0),
                        vector_text(done_job, RES_VALLEY_BEST0)));
      void'(tb_check(done_job.result[RES_VALLEY_SEARCHED] != 0,
                     {done_job.describe(), " model ran no valley search"}));
    end
    void'(tb_check_eq(valley_jobs[0].senses_seen, valley_jobs[0].result[RES_SENSES], "valley senses of the first job"));
    stop_reader();
    check_counters(1'b1);
  endtask

  // Sense failures, wrong lengths and staging errors on every soft role and a sweep sense
  // With stripe members the descriptor also enables XOR, which follows the failed step
  task automatic soft_fault_job(int step_mask, real retention, int role, int occurrence, sense_fault_e fault,
                                bit stage_error, string scenario, int stripe = 0);
    /* verilator no_inline_task */
    tb_job job;
    int n;
    n = -1;
    /* verilator unroll_disable */
    for (int attempt = 0; attempt < 20 && n < 0; attempt++) begin
      new_stressed_job(job, step_mask, CW_NORMAL, retention, 0.0);
      if (stripe > 0) add_stripe(job, stripe, rng.range(0, stripe - 1));
      expect_job(job);
      n = sense_index(job, role, occurrence);
    end
    if (n < 0) $fatal(1, "setup of %s: the model issues no sense with role %0d (%0d)", scenario, role, occurrence);
    if (stage_error) job.stage_error_mask[n] = 1'b1;
    else add_sense_fault(job, n, fault);
    launch(job);
    if (stripe > 0) require_reason(job, CL_STATUS_DELIVERED, CL_STEP_XOR, CL_REASON_NONE, scenario);
    tb_note($sformatf("%s: sense %0d, model %s step %0d", scenario, n, status_name(job.result[RES_STATUS]),
                      job.result[RES_LAST_STEP]));
  endtask

  task automatic test_soft_errors();
    /* verilator no_inline_task */
    cycle_budget = scaled_budget(95_000);
    reset_dut();
    soft_setup(12);
    start_reader();

    // SOFT2 roles, with SOFT3 after it (fresh slot) and alone
    /* verilator unroll_disable */
    for (int role = 1; role <= 3; role++) begin
      soft_fault_job(MaskSoft2 | MaskSoft3, 170.0, role, 0, SENSE_FAIL_MID, 1'b0, "SOFT2 failure, SOFT3 after");
      soft_fault_job(MaskSoft2, 170.0, role, 0, SENSE_FAIL_MID, 1'b0, "SOFT2 failure alone");
    end

    // SOFT3 roles in a fresh slot, and its two senses added to the SOFT2 slot
    /* verilator unroll_disable */
    for (int role = 1; role <= 5; role++)
      soft_fault_job(MaskSoft3, 185.0, role, 0, SENSE_FAIL_MID, 1'b0, "SOFT3 failure, fresh slot");
    soft_fault_job(MaskSoft2 | MaskSoft3, 250.0, CL_ROLE_SOFT_MINUS2, 0, SENSE_FAIL_MID, 1'b0,
                   "SOFT3 failure, reused slot");
    soft_fault_job(MaskSoft2 | MaskSoft3, 250.0, CL_ROLE_SOFT_PLUS2, 0, SENSE_FAIL_MID, 1'b0,
                   "SOFT3 failure, reused slot");

    // SOFT3 fails in mid-stream and XOR rebuilds the codeword from its stripe
    if (CL_XOR_EN) begin
      soft_fault_job(MaskSoft3 | MaskXor, 185.0, rng.range(int'(CL_ROLE_SOFT_CENTER), int'(CL_ROLE_SOFT_PLUS2)), 0,
                     SENSE_FAIL_MID, 1'b0, "SOFT3 failure in a fresh slot, XOR after", 3);
      soft_fault_job(MaskSoft2 | MaskSoft3 | MaskXor, 250.0, CL_ROLE_SOFT_MINUS2, 0, SENSE_FAIL_MID, 1'b0,
                     "SOFT3 failure in the reused slot, XOR after", 2);
    end

    // Failure at the first beat and at the last, wrong lengths and staging write errors
    soft_fault_job(MaskSoft2 | MaskSoft3, 170.0, CL_ROLE_SOFT_PLUS1, 0, SENSE_FAIL_FIRST, 1'b0, "SOFT2 first beat");
    soft_fault_job(MaskSoft3, 185.0, CL_ROLE_SOFT_CENTER, 0, SENSE_FAIL_LAST, 1'b0, "SOFT3 last beat");
    soft_fault_job(MaskSoft2 | MaskSoft3, 170.0, CL_ROLE_SOFT_MINUS1, 0, SENSE_SHORT, 1'b0, "SOFT2 short response");
    soft_fault_job(MaskSoft3, 185.0, CL_ROLE_SOFT_PLUS2, 0, SENSE_LONG, 1'b0, "SOFT3 long response");
    soft_fault_job(MaskSoft2 | MaskSoft3, 170.0, CL_ROLE_SOFT_MINUS1, 0, SENSE_GOOD, 1'b1, "SOFT2 staging error");
    soft_fault_job(MaskSoft3, 185.0, CL_ROLE_SOFT_MINUS2, 0, SENSE_GOOD, 1'b1, "SOFT3 staging error");

    // A sweep sense failing, then SOFT2
    soft_fault_job(MaskValley | MaskSoft2, 170.0, CL_ROLE_VALLEY_BASE + 9, 0, SENSE_FAIL_MID, 1'b0,
                   "sweep failure, SOFT2 after");
    soft_fault_job(MaskValley | MaskSoft2, 170.0, CL_ROLE_VALLEY_BASE + 4, 0, SENSE_GOOD, 1'b1,
                   "sweep staging error, SOFT2 after");

    wait_done("soft_errors");
    stop_reader();
    check_counters(1'b1);
  endtask

  // More soft jobs than slots, and a stale copy of a finished job's soft sense arriving
  // while its slot belongs to another job (design review R3)
  task automatic test_soft_slots();
    /* verilator no_inline_task */
    tb_job job;
    tb_job first;
    int n;
    int requests_before;
    cycle_budget = scaled_budget(105_000);
    reset_dut();
    soft_setup(12);
    start_reader();
    u_sense.sense_min = 1500;
    u_sense.sense_max = 3000;

    new_stressed_job(first, MaskSoft2 | MaskSoft3, CW_NORMAL, 170.0, 0.0);
    expect_job(first);
    n = sense_index(first, CL_ROLE_SOFT_MINUS1, 0);
    add_sense_fault(first, n, SENSE_DUPLICATE);
    launch(first);
    /* verilator unroll_disable */
    for (int i = 0; i < 7; i++) begin
      new_stressed_job(job, (i % 2 == 0) ? (MaskSoft2 | MaskSoft3) : MaskSoft3, CW_NORMAL,
                       rng.chance(50) ? 170.0 : 220.0, 0.0);
      launch(job);
    end
    while (!first.completed) repeat (64) @(posedge clk);

    // The second batch takes the freed slots, then the stale copy comes
    requests_before = u_sense.requests_total;
    /* verilator unroll_disable */
    for (int i = 0; i < 4; i++) begin
      new_stressed_job(job, MaskSoft2 | MaskSoft3, CW_NORMAL, 170.0, 0.0);
      launch(job);
    end
    while (u_sense.requests_total < requests_before + 2) @(posedge clk);
    u_sense.release_stale();
    wait_done("soft_slots");
    while (!u_sense.stream_idle()) @(posedge clk);
    repeat (2000) @(posedge clk);
    void'(tb_check_eq(u_sense.stale_sent, 1, "stale copies sent"));
    void'(tb_check_eq(soft_jobs_max, CL_SOFT_SLOTS, "jobs holding soft senses at once"));
    stop_reader();
    check_counters(1'b1);
  endtask

  // Soft decodes that converge to a wrong codeword: the job moves on and nothing is delivered
  task automatic test_soft_wrong();
    /* verilator no_inline_task */
    tb_job job;
    int zeros[8];
    cycle_budget = scaled_budget(55_000);
    reset_dut();
    soft_setup(12);
    start_reader();

    // A codeword stored with a wrong CRC: SOFT2 and SOFT3 both converge to it
    /* verilator unroll_disable */
    for (int i = 0; i < 3; i++) begin
      find_job(job, MaskHard | MaskRetry | MaskSoft2 | MaskSoft3, CW_BAD_CRC, 170.0, 0.0,
               CL_STATUS_UNCORRECTABLE, CL_STEP_SOFT3, "soft_wrong bad CRC");
      if (job.result[RES_REASON] != CL_REASON_MISCORRECTION || job.result[RES_MISCORRECTIONS] < 2)
        $fatal(1, "setup of soft_wrong: model reason %0d with %0d miscorrections", job.result[RES_REASON],
               job.result[RES_MISCORRECTIONS]);
      launch(job);
    end

    // An all-zero SOFT2 table converges to the all-zero codeword, then SOFT3 delivers
    foreach (zeros[i]) zeros[i] = 0;
    /* verilator unroll_disable */
    for (int i = 0; i < 2; i++) begin
      tb_job candidate;
      /* verilator unroll_disable */
      for (int attempt = 0; attempt < 40; attempt++) begin
        new_stressed_job(candidate, MaskSoft2 | MaskSoft3, CW_NORMAL, 185.0, 0.0);
        set_llr(int'(candidate.address.die), int'(candidate.address.page_type), 1, zeros);
        expect_job(candidate);
        if (model_gives(candidate, CL_STATUS_DELIVERED, CL_STEP_SOFT3) &&
            candidate.result[RES_MISCORRECTIONS] == 1)
          break;
      end
      if (!model_gives(candidate, CL_STATUS_DELIVERED, CL_STEP_SOFT3))
        $fatal(1, "setup of soft_wrong: no SOFT3 delivery after a SOFT2 miscorrection");
      launch(candidate);
    end

    wait_done("soft_wrong");
    stop_reader();
    check_counters(1'b1);
  endtask

  // Last beat of a SOFT3 read to decoder start, with an engine free and with both busy
  function automatic realtime start_after(realtime at);
    foreach (eng_start_times[i]) if (eng_start_times[i] > at) return eng_start_times[i];
    return -1.0;
  endfunction

  function automatic int starts_between(realtime from, realtime upto);
    int count;
    count = 0;
    foreach (eng_start_times[i]) if (eng_start_times[i] > from && eng_start_times[i] <= upto) count++;
    return count;
  endfunction

  localparam realtime ClockPeriod = 2.6;
  localparam int SoftLatencyLimit = 700;

  task automatic test_latency();
    /* verilator no_inline_task */
    tb_job job;
    tb_job busy[2];
    int worst;
    int total;
    int runs;
    realtime last_beat;
    realtime start;
    realtime launched;
    cycle_budget = scaled_budget(150_000);
    reset_dut();
    soft_setup(20);
    start_reader();

    // Full AXI bandwidth and a sense stream without gaps
    u_mem.aw_ready_pct = 100;
    u_mem.w_ready_pct = 100;
    u_mem.ar_ready_pct = 100;
    u_mem.b_valid_pct = 100;
    u_mem.r_valid_pct = 100;
    u_mem.b_delay_max = 0;
    u_mem.r_delay_max = 0;
    u_sense.req_ready_pct = 100;
    u_sense.tvalid_pct = 100;
    u_sense.sense_min = 400;
    u_sense.sense_max = 400;

    // One job at a time: SOFT3 into a fresh slot and SOFT3 added to the SOFT2 slot
    worst = 0;
    total = 0;
    runs = 0;
    /* verilator unroll_disable */
    for (int i = 0; i < 6; i++) begin
      int cycles;
      new_stressed_job(job, (i % 2 == 0) ? MaskSoft3 : (MaskSoft2 | MaskSoft3), CW_NORMAL, 250.0, 0.0);
      launch(job);
      if (job.result[RES_STEP_DECODES0+STEP_SOFT3] != 1) $fatal(1, "setup of latency: no SOFT3 decode");
      while (!job.completed) repeat (16) @(posedge clk);
      last_beat = soft_end_time[job.ctx_index];
      start = start_after(last_beat);
      if (!tb_check(start > 0.0, $sformatf("%s: no decoder start after the last SOFT3 beat", job.describe())))
        continue;
      cycles = int'((start - last_beat) / ClockPeriod);
      tb_note($sformatf("%s: %0d cycles from the last SOFT3 beat (role %0d) to decoder start", job.describe(), cycles,
                        soft_end_role[job.ctx_index]));
      void'(tb_check(cycles <= SoftLatencyLimit, $sformatf(
                     "%s: %0d cycles from the last SOFT3 beat to decoder start, limit %0d",
                     job.describe(), cycles, SoftLatencyLimit)));
      if (cycles > worst) worst = cycles;
      total += cycles;
      runs++;
    end
    if (runs != 0)
      $display("latency: last SOFT3 beat to decoder start with an engine free: %0d cycles at most, %0d on average over %0d reads (limit %0d)",
               worst, total / runs, runs, SoftLatencyLimit);

    // Both engines busy with 20-iteration hard decodes when the last beat comes
    new_stressed_job(job, MaskSoft3, CW_NORMAL, 250.0, 0.0);
    launch(job);
    while (job.senses_seen == 0) @(posedge clk);
    repeat (800) @(posedge clk);
    launched = $realtime;
    /* verilator unroll_disable */
    for (int i = 0; i < 2; i++) begin
      /* verilator unroll_disable */
      for (int attempt = 0; attempt < 20; attempt++) begin
        new_job(busy[i], MaskHard, CW_NORMAL, 1'b1);
        expect_job(busy[i]);
        if (busy[i].result[RES_ITERATIONS] == 20) break;
      end
      if (busy[i].result[RES_ITERATIONS] != 20) $fatal(1, "setup of latency: busy decode of %0d iterations",
                                                       busy[i].result[RES_ITERATIONS]);
      launch(busy[i]);
    end
    while (!job.completed || !busy[0].completed || !busy[1].completed) repeat (16) @(posedge clk);
    last_beat = soft_end_time[job.ctx_index];
    start = start_after(last_beat);
    if (tb_check_eq(starts_between(launched, last_beat), 2, "decoder starts of the busy jobs before the last SOFT3 beat") &&
        tb_check(start > 0.0, "decoder start after the last SOFT3 beat with both engines busy"))
      $display("latency: last SOFT3 beat to decoder start with both engines busy: %0d cycles",
               int'((start - last_beat) / ClockPeriod));
    wait_done("latency");
    stop_reader();
    check_counters(1'b1);
  endtask

  // Retry walks that run out of entries, with XOR enabled or not, from a stored history entry
  task automatic test_retry_exhausted();
    /* verilator no_inline_task */
    localparam int Length = 3;
    localparam int Limit = 5;
    localparam int HistoryEntry = 2;
    tb_job job;
    int page_type;
    int group;
    int walk_start;
    int masks[4];
    byte vector[CL_LEVELS];
    cycle_budget = scaled_budget(150_000);
    reset_dut();
    configure(8);
    start_reader();
    tune_retry_vectors();
    page_type = rng.range(0, CL_PAGE_TYPES - 1);
    set_retry_length(Length, Length, Length);
    set_retry_limit(Limit);

    // Every entry moves the levels away from the good vector, each by its own amount
    /* verilator unroll_disable */
    for (int e = 0; e < Length; e++) begin
      scaled_vector(page_type, -(e + 1), 2, vector);
      set_retry_entry(page_type, e, vector);
    end
    walk_start = CL_HISTORY_EN ? HistoryEntry : 0;
    if (retry_shadow[page_type][0+:CL_LEVELS] == retry_shadow[page_type][HistoryEntry*CL_LEVELS+:CL_LEVELS])
      $fatal(1, "setup of retry_exhausted: entries 0 and %0d are the same vector", HistoryEntry);

    // The last job carries a stripe list that is refused when XOR is built. Where XOR is
    // built, the others carry a real stripe and XOR delivers after the exhausted walk.
    masks[0] = MaskHard | MaskRetry;
    masks[1] = MaskHard | MaskRetry | MaskXor;
    masks[2] = MaskRetry | MaskXor;
    masks[3] = MaskHard | MaskRetry | MaskXor;
    /* verilator unroll_disable */
    foreach (masks[m]) begin
      bit bad_list;
      bit rebuilt;
      int status;
      bad_list = m == 3;
      rebuilt = CL_XOR_EN && !bad_list && (masks[m] & MaskXor) != 0;
      status = (bad_list && CL_XOR_EN) ? CL_STATUS_BAD_DESCRIPTOR :
               rebuilt ? CL_STATUS_DELIVERED : CL_STATUS_UNCORRECTABLE;
      group = free_group(page_type);
      set_history(group, page_type, HistoryEntry);
      check_history(group, page_type, "HISTORY written before an exhausted walk");
      /* verilator unroll_disable */
      for (int attempt = 0; attempt < 20; attempt++) begin
        new_job(job, masks[m], CW_NORMAL, 1'b1, page_type, group);
        if (rebuilt) begin
          add_stripe(job, 3, rng.range(0, 2));
        end else if ((masks[m] & MaskXor) != 0) begin
          job.words[5] = bad_list ? 32'h0009_0004 : 32'h0009_0000;
          job.words[6] = bad_list ? 32'd0 : 32'd3;
        end
        expect_job(job);
        if (job.result[RES_STATUS] == status) break;
      end
      launch(job);
      if (status == CL_STATUS_BAD_DESCRIPTOR) begin
        require(job, status, CL_STEP_NONE, "retry_exhausted with a bad stripe list");
        wait_done("retry_exhausted with a bad stripe list");
        continue;
      end
      require(job, status, rebuilt ? CL_STEP_XOR : CL_STEP_RETRY, "retry_exhausted");
      if ((!rebuilt && job.result[RES_REASON] != int'(CL_REASON_ITER_LIMIT)) || job.result[RES_RETRY_READS] != Limit)
        $fatal(1, "setup of retry_exhausted: model gives reason %0d after %0d retry reads",
               job.result[RES_REASON], job.result[RES_RETRY_READS]);
      wait_done("retry_exhausted");

      // The first sense is the first walk position
      for (int l = 0; l < CL_LEVELS; l++)
        void'(tb_check_eq(int'(job.first_offsets[l]), int'(retry_shadow[page_type][walk_start*CL_LEVELS+l]),
                          $sformatf("%s first retry sense level %0d offset", job.describe(), l)));
      check_history(group, page_type, "HISTORY after an exhausted walk");
    end

    stop_reader();
    check_counters(1'b1);
  endtask

  // XOR stripes

  // Stripe of count members for a job, each on a fresh wordline: count - 1 data codewords
  // and a parity codeword at list position parity_at. The parity codeword is the XOR of the
  // target and the data members, with K added for an even number of them, so every
  // codeword of the stripe is a normal codeword with its CRC. Member bad_member sits on a
  // wordline with a retention shift that a read at zero offsets does not survive.
  task automatic add_stripe(tb_job job, int count, int parity_at, int bad_member = -1);
    /* verilator no_inline_task */
    int data_addrs[5*(CL_XOR_MEMBERS_MAX+1)];
    int data_count;
    nand_addr_t parity;
    foreach (data_addrs[i]) data_addrs[i] = 0;
    data_addrs[0] = int'(job.address.die);
    data_addrs[1] = int'(job.address.block);
    data_addrs[2] = int'(job.address.page);
    data_addrs[3] = int'(job.address.page_type);
    data_addrs[4] = int'(job.address.codeword);
    data_count = 1;
    parity = job.address;
    job.members.delete();
    /* verilator unroll_disable */
    for (int m = 0; m < count; m++) begin
      nand_addr_t address;
      address = new_address(rng.range(0, CL_HISTORY_GROUPS - 1), rng.range(0, 2), rng.range(0, 3));
      foreach (scratch_kinds[i]) scratch_kinds[i] = int'(CW_NORMAL);
      if (cl_tb_program(int'(address.die), int'(address.block), int'(address.page), scratch_kinds,
                        (m == bad_member) ? 480.0 : 0.0, 0.0) != 0)
        $fatal(1, "NAND model refused stripe member %0d", m);
      if (m == parity_at) begin
        parity = address;
      end else begin
        data_addrs[5*data_count] = int'(address.die);
        data_addrs[5*data_count+1] = int'(address.block);
        data_addrs[5*data_count+2] = int'(address.page);
        data_addrs[5*data_count+3] = int'(address.page_type);
        data_addrs[5*data_count+4] = int'(address.codeword);
        data_count++;
      end
      job.members.push_back(address);
    end
    if (cl_tb_program_parity(int'(parity.die), int'(parity.block), int'(parity.page),
                             int'(parity.page_type), int'(parity.codeword), data_addrs, count) != 0)
      $fatal(1, "stripe parity of %0d data codewords is not a codeword", count);

    // One 32-byte record per member, words 1 and 2 of a descriptor
    job.list_addr = alloc_buffer(32 * count);
    foreach (job.members[m]) begin
      logic [255:0] record;
      record = '0;
      record[31:0] = {22'd0, job.members[m].codeword, job.members[m].page_type, job.members[m].die};
      record[63:32] = {4'd0, job.members[m].page, job.members[m].block};
      u_mem.write_beat(longint'(job.list_addr) + 32 * m, record);
    end
    job.words[0][16+STEP_XOR] = 1'b1;
    job.words[5] = job.list_addr;
    job.words[6] = 32'(count);
  endtask

  task automatic xor_job(output tb_job job, input int step_mask, input bit aged, input int count,
                         input int bad_member = -1);
    /* verilator no_inline_task */
    new_job(job, step_mask, CW_NORMAL, aged);
    add_stripe(job, count, rng.range(0, count - 1), bad_member);
  endtask

  function automatic void require_reason(tb_job job, int status, int step, int reason, string scenario);
    require(job, status, step, scenario);
    if (job.result[RES_REASON] != reason)
      $fatal(1, "setup of %s: model reason %0d, the test needs %0d", scenario, job.result[RES_REASON], reason);
  endfunction

  task automatic test_xor();
    /* verilator no_inline_task */
    int counts[4];
    tb_job job;
    longint unsigned list_addr;
    cycle_budget = scaled_budget(245_000);
    reset_dut();
    configure(8);
    start_reader();
    if (!CL_XOR_EN) $fatal(1, "test xor needs a build with XOR");

    // Stripes of 2, 3, 31 and 32 codewords: odd and even member counts
    counts = '{1, 2, 30, 31};
    foreach (counts[i]) begin
      xor_job(job, MaskXor, 1'b0, counts[i]);
      launch(job);
      require(job, CL_STATUS_DELIVERED, CL_STEP_XOR, $sformatf("xor stripe of %0d members", counts[i]));
      wait_done($sformatf("xor stripe of %0d members", counts[i]));
    end

    // HARD fails on an aged read and the rebuild delivers
    xor_job(job, MaskHard | MaskXor, 1'b1, 4);
    launch(job);
    require(job, CL_STATUS_DELIVERED, CL_STEP_XOR, "xor after HARD");

    // Member failures, each on the last member of the list
    xor_job(job, MaskXor, 1'b0, 3, 2);
    launch(job);
    require_reason(job, CL_STATUS_UNCORRECTABLE, CL_STEP_XOR, CL_REASON_STRIPE, "xor member that does not decode");
    xor_job(job, MaskXor, 1'b0, 4);
    job.member_sense_fail[3] = 1'b1;
    launch(job);
    require_reason(job, CL_STATUS_UNCORRECTABLE, CL_STEP_XOR, CL_REASON_SENSE, "xor member sense failure");
    xor_job(job, MaskHard | MaskXor, 1'b1, 3);
    job.member_stage_error[2] = 1'b1;
    launch(job);
    require_reason(job, CL_STATUS_UNCORRECTABLE, CL_STEP_XOR, CL_REASON_AXI, "xor member staging error");
    xor_job(job, MaskXor, 1'b0, 2);
    job.member_load_error[1] = 1'b1;
    launch(job);
    require_reason(job, CL_STATUS_UNCORRECTABLE, CL_STEP_XOR, CL_REASON_AXI, "xor member load error");

    // Read errors on the stripe list, placed by launch in any burst. The members listed
    // ahead of the failed record may be sensed and decoded first.
    xor_job(job, MaskXor, 1'b0, 5);
    job.list_error = 1'b1;
    launch(job);
    require_reason(job, CL_STATUS_UNCORRECTABLE, CL_STEP_XOR, CL_REASON_STRIPE, "xor list read error");

    // A list of 31 records from five records below a 4 KB boundary, read in bursts of 5, 16
    // and 10 records
    xor_job(job, MaskXor, 1'b0, 31);
    list_addr = (next_buffer_addr + 4095) / 4096 * 4096 + 4096 - 5 * 32;
    /* verilator unroll_disable */
    for (int m = 0; m < 31; m++)
      u_mem.write_beat(list_addr + 32 * m, u_mem.read_beat(longint'(job.list_addr) + 32 * m));
    next_buffer_addr = list_addr + 31 * 32;
    job.list_addr = 32'(list_addr);
    job.words[5] = job.list_addr;
    job.list_error = 1'b1;
    launch(job);
    require_reason(job, CL_STATUS_UNCORRECTABLE, CL_STEP_XOR, CL_REASON_STRIPE,
                   "xor list read error in a list of three bursts");

    // A member sense failure ahead of a failed record gives SENSE when it reaches the
    // scheduler first, and members after it may already be sensed
    xor_job(job, MaskXor, 1'b0, 20);
    job.member_sense_fail[1] = 1'b1;
    job.list_error = 1'b1;
    job.members_ahead = 1'b1;
    launch(job);
    require(job, CL_STATUS_UNCORRECTABLE, CL_STEP_XOR,
            "xor list read error behind a member sense failure");
    wait_done("xor failures");

    // Two stripes at once and a third waiting for an accumulator
    /* verilator unroll_disable */
    for (int i = 0; i < 3; i++) begin
      xor_job(job, MaskXor, 1'b0, 6 + i);
      launch(job);
      require(job, CL_STATUS_DELIVERED, CL_STEP_XOR, "xor stripes at once");
    end
    wait_done("xor stripes at once");

    stop_reader();
    check_counters(1'b1);
  endtask

  // Aborts and the watchdog

  localparam int WatchdogUnit = 1024;

  task automatic abort_tag(tb_job job);
    /* verilator no_inline_task */
    tb_note($sformatf("abort of tag 0x%04h (%s)", job.tag, job.describe()));
    reg_write(REG_ABORT, 32'(job.tag));
  endtask

  // The job stops while sense or decode index is pending; the fields checked are those an
  // abort cannot leave in between (status, step, reason, restarts, miscorrections)
  function automatic void expect_stop(tb_job job, int status, int at, int index);
    job.abort_at = at;
    job.abort_index = index;
    job.abort_status = status;
    job.aborted_check = 1'b1;
  endfunction

  // A new job straight after an abort must complete as the model says (R1)
  task automatic follow_up(tb_job stopped, ref int reused);
    /* verilator no_inline_task */
    tb_job next;
    new_job(next, MaskHard, CW_NORMAL, 1'b0);
    launch(next);
    while (!next.completed || !stopped.completed) repeat (16) @(posedge clk);
    // Context reuse is noted, not required: the free list order is the block's choice
    if (next.completed_ctx == stopped.completed_ctx) reused++;
  endtask

  task automatic wait_fetched();
    /* verilator no_inline_task */
    logic [31:0] head;
    do begin
      repeat (32) @(posedge clk);
      reg_read(CL_REG_DESC_HEAD, head);
    end while (int'(head[6:0]) != desc_tail);
  endtask

  // A HARD job whose decode runs to the iteration limit
  task automatic long_hard_job(output tb_job job);
    /* verilator no_inline_task */
    /* verilator unroll_disable */
    for (int attempt = 0; attempt < 40; attempt++) begin
      new_job(job, MaskHard, CW_NORMAL, 1'b1);
      expect_job(job);
      if (job.result[RES_ITERATIONS] == cfg_iter_limit) return;
    end
    $fatal(1, "setup: no HARD job runs to the iteration limit");
  endtask

  // Abort by tag swept across data out, from 96 cycles before the first data-out burst of an
  // undisturbed job (timed from the start of the engine's output pass) to 64 cycles past its
  // last write response. The other 63 contexts are quarantined, so the job posted at once
  // after each abort takes the aborted job's context. Each outcome must be DELIVERED with the
  // model's fields and payload, or ABORTED with the fields as they stood before the decode
  // result and whole bursts of the correct payload.
  localparam int SweepPoints = 10;

  task automatic abort_data_out_sweep(ref int reused);
    /* verilator no_inline_task */
    tb_job job;
    int columns_before;
    longint unsigned start;
    int first_burst;
    int last_response;
    int from;
    int span;
    int delivered;
    int no_beats;
    int some_bursts;
    int whole_payload;
    int reused_before;

    // Output pass start to the first data-out burst and to the last response, job left alone
    new_job(job, MaskHard, CW_NORMAL, 1'b0);
    columns_before = dec_out_columns;
    launch(job);
    require(job, CL_STATUS_DELIVERED, CL_STEP_HARD, "abort sweep calibration");
    while (dec_out_columns == columns_before) @(posedge clk);
    start = cycle;
    while (job.out_beats == 0) @(posedge clk);
    first_burst = int'(cycle - start);
    while (job.out_beats < CL_PAYLOAD_BEATS || !u_mem.idle()) @(posedge clk);
    last_response = int'(cycle - start);
    await_job(job, 50_000, "abort sweep calibration");
    from = (first_burst > 96) ? first_burst - 96 : 0;
    span = last_response + 64 - from;
    progress($sformatf("abort sweep: first data-out burst %0d and last response %0d cycles after the output pass start",
                       first_burst, last_response));

    quarantine_contexts(CL_JOBS - 1);
    delivered = 0;
    no_beats = 0;
    some_bursts = 0;
    whole_payload = 0;
    /* verilator unroll_disable */
    for (int p = 0; p < SweepPoints; p++) begin
      int offset;
      offset = from + p * span / (SweepPoints - 1);
      new_job(job, MaskHard, CW_NORMAL, 1'b0);
      job.race = 1'b1;
      job.stop_fields = 1'b1;
      expect_stop(job, CL_STATUS_ABORTED, ABORT_AT_DECODE, 0);
      columns_before = dec_out_columns;
      launch(job);
      if (job.alt_result[RES_STATUS] != int'(CL_STATUS_DELIVERED))
        $fatal(1, "setup of the abort sweep: the model does not deliver %s", job.describe());
      while (dec_out_columns == columns_before && !job.completed) @(posedge clk);
      repeat (offset) @(posedge clk);
      abort_tag(job);
      reused_before = reused;
      follow_up(job, reused);
      void'(tb_check(reused == reused_before + 1, $sformatf(
                     "%s: the next job took another context than the only free one", job.describe())));
      if (!job.race_stopped) delivered++;
      else if (job.out_beats == 0) no_beats++;
      else if (job.out_beats < CL_PAYLOAD_BEATS) some_bursts++;
      else whole_payload++;
      progress($sformatf("abort sweep: offset %0d, %s with %0d data-out beats", offset,
                         status_name(job.result[RES_STATUS]), job.out_beats));
    end
    $display("abort: data-out sweep of %0d aborts from %0d to %0d cycles after the output pass start: %0d DELIVERED, ABORTED with no burst %0d, with some bursts %0d, with the whole payload %0d",
             SweepPoints, from, from + span, delivered, no_beats, some_bursts, whole_payload);
    release_quarantine();
    progress("abort sweep: quarantine released");
  endtask

  // Live jobs whose model run writes a payload that is not all written yet
  function automatic int payloads_open();
    int count;
    count = 0;
    foreach (jobs[i])
    if (jobs[i].submitted && !jobs[i].completed && !jobs[i].abandoned &&
        jobs[i].result[RES_PAYLOAD_WRITTEN] != 0 && jobs[i].out_beats < CL_PAYLOAD_BEATS)
      count++;
    return count;
  endfunction

  // Wait until every job ahead of and behind a full completion ring has its outcome decided:
  // every decode counted and every payload written with every response back. A counted
  // decode with the buffer idle is not enough, because the buffer is idle too before the
  // first data-out burst and between two of them, and an abort or expiry taken there stops
  // the job. That holds for the jobs in the ring as much as for the one behind it. The
  // result then gets 64 cycles to reach the scheduler.
  task automatic wait_delivered_in_full_ring(tb_job job, int decodes_before);
    /* verilator no_inline_task */
    logic [31:0] value;
    int waited;
    bit early;
    waited = 0;
    early = 1'b0;
    do begin
      repeat (500) @(posedge clk);
      waited += 500;
      reg_read(CL_REG_DECODES, value);
      if (!early && int'(value) >= decodes_before + RING_ENTRIES + 1 && u_mem.idle() &&
          job.out_beats < CL_PAYLOAD_BEATS) begin
        early = 1'b1;
        progress($sformatf("every decode counted and the buffer idle with %0d of %0d data-out beats of %s written",
                           job.out_beats, CL_PAYLOAD_BEATS, job.describe()));
      end
    end while ((int'(value) < decodes_before + RING_ENTRIES + 1 || job.out_beats < CL_PAYLOAD_BEATS ||
                payloads_open() != 0 || !u_mem.idle()) && waited < 400_000);
    void'(tb_check(int'(value) >= decodes_before + RING_ENTRIES + 1,
                   "every decode done with the completion ring full"));
    void'(tb_check_eq(payloads_open(), 0, "jobs with data out unfinished with the completion ring full"));
    void'(tb_check_eq(job.out_beats, CL_PAYLOAD_BEATS,
                      "data-out beats written with the completion ring full"));
    void'(tb_check_eq(u_mem.writes_open(longint'(job.out_addr), longint'(job.out_addr) + PAYLOAD_BYTES), 0,
                      "data-out bursts without their response with the completion ring full"));
    repeat (64) @(posedge clk);
  endtask

  task automatic test_abort();
    /* verilator no_inline_task */
    tb_job job;
    tb_job busy[2];
    int reused;
    int stopped_count;
    int starts;
    int decodes_before;
    bit shown;
    logic [31:0] value;
    cycle_budget = scaled_budget(300_000);
    reset_dut();
    configure(20);
    start_reader();
    tune_retry_vectors();
    set_retry_length(4, 4, 4);
    set_retry_limit(4);
    for (int t = 0; t < CL_PAGE_TYPES; t++) load_retry_table(t, 4, 1);
    log_internal_free = 1'b1;
    reused = 0;

    // Queued: the sense port takes nothing, so the first retry sense waits in the block
    u_sense.req_ready_pct = 0;
    new_job(job, MaskRetry, CW_NORMAL, 1'b1);
    expect_stop(job, CL_STATUS_ABORTED, ABORT_AT_SENSE, 0);
    launch(job);
    wait_fetched();
    repeat (200) @(posedge clk);
    abort_tag(job);
    // A request already on the port stays valid until taken, so the port opens after the abort
    repeat (256) @(posedge clk);
    shown = sense_req_valid;
    u_sense.req_ready_pct = 60;
    follow_up(job, reused);
    if (!shown)
      void'(tb_check_eq(job.senses_seen, 0, "sense requests of a job aborted while queued"));

    // Sense outstanding: the response is withheld until after the completion (R4)
    new_job(job, MaskRetry, CW_NORMAL, 1'b1);
    add_sense_fault(job, 0, SENSE_WITHHOLD);
    expect_stop(job, CL_STATUS_ABORTED, ABORT_AT_SENSE, 0);
    launch(job);
    while (job.senses_seen == 0) @(posedge clk);
    abort_tag(job);
    while (!job.completed) repeat (16) @(posedge clk);
    reg_read(CL_REG_STATUS, value);
    void'(tb_check(value[14:8] != 0, "STATUS quarantined contexts with an aborted sense outstanding"));
    u_sense.release_withheld();
    follow_up(job, reused);

    // Staging: writes crawl while the aborted read is staged
    u_mem.aw_ready_pct = 5;
    u_mem.b_delay_max = 400;
    new_job(job, MaskRetry, CW_NORMAL, 1'b1);
    expect_stop(job, CL_STATUS_ABORTED, ABORT_AT_SENSE, 0);
    launch(job);
    while (job.stage_cycle == 0) @(posedge clk);
    abort_tag(job);
    follow_up(job, reused);
    u_mem.aw_ready_pct = 70;
    u_mem.b_delay_max = 20;

    // Loading: read data crawls while the HARD input is loaded
    u_mem.r_valid_pct = 3;
    new_job(job, MaskHard, CW_NORMAL, 1'b0);
    expect_stop(job, CL_STATUS_ABORTED, ABORT_AT_DECODE, 0);
    launch(job);
    while (job.load_cycle == 0) @(posedge clk);
    repeat (20) @(posedge clk);
    abort_tag(job);
    u_mem.r_valid_pct = 80;
    follow_up(job, reused);

    // Bank queued: both engines hold 20-iteration decodes
    long_hard_job(busy[0]);
    launch(busy[0]);
    long_hard_job(busy[1]);
    launch(busy[1]);
    while (busy[0].load_cycle == 0 || busy[1].load_cycle == 0) @(posedge clk);
    repeat (600) @(posedge clk);
    new_job(job, MaskHard, CW_NORMAL, 1'b0);
    expect_stop(job, CL_STATUS_ABORTED, ABORT_AT_DECODE, 0);
    launch(job);
    while (job.load_cycle == 0) @(posedge clk);
    repeat (4 * CL_CW_BEATS) @(posedge clk);
    abort_tag(job);
    follow_up(job, reused);
    wait_done("abort with both engines busy");

    // Inside an engine, timed from cl_top's engine start
    long_hard_job(job);
    expect_stop(job, CL_STATUS_ABORTED, ABORT_AT_DECODE, 0);
    starts = eng_starts;
    launch(job);
    while (eng_starts == starts) @(posedge clk);
    repeat (rng.range(300, 1500)) @(posedge clk);
    abort_tag(job);
    follow_up(job, reused);

    // Output pass, cl_post and data out: the abort races the end of the job, which either
    // stops or delivers as if no abort had come
    stopped_count = 0;
    /* verilator unroll_disable */
    for (int i = 0; i < 8; i++) begin
      new_job(job, MaskHard, CW_NORMAL, i % 2 == 1);
      job.race = 1'b1;
      expect_stop(job, CL_STATUS_ABORTED, ABORT_AT_DECODE, 0);
      if (i >= 6) u_mem.b_delay_max = 400;
      starts = eng_starts;
      launch(job);
      if (i < 6) begin
        while (eng_starts == starts) @(posedge clk);
        repeat (150 + 300 * i) @(posedge clk);
      end else begin
        while (job.out_beats == 0 && !job.completed) @(posedge clk);
      end
      abort_tag(job);
      follow_up(job, reused);
      if (job.race_stopped) stopped_count++;
      u_mem.b_delay_max = 20;
    end
    $display("abort: %0d of 8 aborts near the end of a decode stopped the job", stopped_count);
    abort_data_out_sweep(reused);

    // Waiting for ring room: the outcome is fixed, so an abort and an expiry change nothing (R2)
    reader_hold = 1'b1;
    reg_read(CL_REG_DECODES, value);
    decodes_before = int'(value);
    launch_fresh(RING_ENTRIES);
    new_job(job, MaskHard, CW_NORMAL, 1'b0);
    launch(job);
    require(job, CL_STATUS_DELIVERED, CL_STEP_HARD, "abort while waiting for ring room");
    wait_delivered_in_full_ring(job, decodes_before);
    reg_read(CL_REG_CPL_TAIL, value);
    void'(tb_check_eq((int'(value[6:0]) - cpl_head) & 127, RING_ENTRIES, "completion ring fill"));
    abort_tag(job);
    reg_write(CL_REG_WATCHDOG, 32'd1);
    repeat (3 * WatchdogUnit) @(posedge clk);
    reg_write(CL_REG_WATCHDOG, 32'd0);
    reader_hold = 1'b0;
    wait_done("abort while waiting for ring room");

    // An abort of a tag that no job has is ignored
    reg_write(REG_ABORT, 32'(next_tag ^ 16'h8000));
    launch_fresh(2);
    wait_done("abort");
    $display("abort: the job after an abort took the aborted context %0d times", reused);
    stop_reader();
    check_counters(1'b1);
  endtask

  // Turn the watchdog on once the job has run more than two units, so it expires at the
  // next unit boundary wherever it stands, and wait until that expiry is due
  task automatic expire_now(tb_job job);
    /* verilator no_inline_task */
    while (cycle < job.submit_cycle + 2 * WatchdogUnit + 256) @(posedge clk);
    reg_write(CL_REG_WATCHDOG, 32'd1);
    repeat (WatchdogUnit + 64 + 256) @(posedge clk);
  endtask

  // After the stopped job's completion the watchdog is turned off, so the job that follows
  // is checked in full. With every other context quarantined the next job has only the
  // stopped job's context to take.
  task automatic watchdog_follow_up(tb_job stopped, bit forced, ref int reused);
    /* verilator no_inline_task */
    int reused_before;
    await_job(stopped, 16 * WatchdogUnit, "watchdog stage");
    reg_write(CL_REG_WATCHDOG, 32'd0);
    reused_before = reused;
    follow_up(stopped, reused);
    if (forced)
      void'(tb_check(reused == reused_before + 1, $sformatf(
                     "%s: the next job took another context than the only free one",
                     stopped.describe())));
  endtask

  // Jobs whose first sense is withheld are aborted one at a time and keep their contexts
  // quarantined until the senses return. Aborts are used rather than expiries, because 63
  // expiries would overflow the error log.
  task automatic quarantine_contexts(int count);
    /* verilator no_inline_task */
    tb_job held[$];
    logic [31:0] value;
    /* verilator unroll_disable */
    for (int i = 0; i < count; i++) begin
      tb_job job;
      new_job(job, MaskRetry, CW_NORMAL, 1'b1);
      add_sense_fault(job, 0, SENSE_WITHHOLD);
      expect_stop(job, CL_STATUS_ABORTED, ABORT_AT_SENSE, 0);
      launch(job);
      held.push_back(job);
    end
    foreach (held[i]) begin
      while (held[i].senses_seen == 0 && cycle < held[i].submit_cycle + 16 * WatchdogUnit)
        @(posedge clk);
      abort_tag(held[i]);
      await_job(held[i], 16 * WatchdogUnit, "context quarantined", 1'b1);
    end
    progress($sformatf("%0d contexts quarantined", count));
    reg_read(CL_REG_STATUS, value);
    void'(tb_check_eq(value[14:8], count, "STATUS quarantined contexts"));
  endtask

  task automatic release_quarantine();
    /* verilator no_inline_task */
    logic [31:0] value;
    u_sense.release_withheld();
    while (!u_sense.stream_idle() || u_sense.outstanding() != 0) repeat (64) @(posedge clk);
    repeat (2000) @(posedge clk);
    reg_read(CL_REG_STATUS, value);
    void'(tb_check_eq(value[14:8], 0, "STATUS quarantined contexts once the senses returned"));
  endtask

  // Expiry at each place a job can wait, each held there by the testbench until the expiry
  // is due and followed by a new job
  task automatic watchdog_stages();
    /* verilator no_inline_task */
    tb_job job;
    tb_job busy[2];
    int reused;
    logic [31:0] value;
    int decodes_before;
    reused = 0;
    reg_write(CL_REG_WATCHDOG, 32'd0);

    // Bank queued behind two 20-iteration decodes, which expire inside their engines or end
    // first
    /* verilator unroll_disable */
    for (int e = 0; e < 2; e++) begin
      long_hard_job(busy[e]);
      busy[e].race = 1'b1;
      expect_stop(busy[e], CL_STATUS_TIMEOUT, ABORT_AT_DECODE, 0);
      launch(busy[e]);
    end
    while ((busy[0].load_cycle == 0 || busy[1].load_cycle == 0) &&
           cycle < busy[1].submit_cycle + 16 * WatchdogUnit)
      @(posedge clk);
    repeat (600) @(posedge clk);
    new_job(job, MaskHard, CW_NORMAL, 1'b0);
    expect_stop(job, CL_STATUS_TIMEOUT, ABORT_AT_DECODE, 0);
    launch(job);
    expire_now(job);
    watchdog_follow_up(job, 1'b0, reused);
    await_job(busy[0], 16 * WatchdogUnit, "watchdog stage, busy engine 0");
    await_job(busy[1], 16 * WatchdogUnit, "watchdog stage, busy engine 1");

    // The next three stages run with one free context
    quarantine_contexts(CL_JOBS - 1);

    // Staging: no write response returns until the expiry is due
    new_job(job, MaskRetry, CW_NORMAL, 1'b1);
    expect_stop(job, CL_STATUS_TIMEOUT, ABORT_AT_SENSE, 0);
    u_mem.b_valid_pct = 0;
    launch(job);
    while (job.stage_cycle == 0 && cycle < job.submit_cycle + 16 * WatchdogUnit) @(posedge clk);
    void'(tb_check(job.stage_cycle != 0, "watchdog while staging: staging started"));
    expire_now(job);
    u_mem.b_valid_pct = 70;
    watchdog_follow_up(job, 1'b1, reused);

    // Loading: no read data returns until the expiry is due
    new_job(job, MaskHard, CW_NORMAL, 1'b0);
    expect_stop(job, CL_STATUS_TIMEOUT, ABORT_AT_DECODE, 0);
    u_mem.r_valid_pct = 0;
    launch(job);
    expire_now(job);
    u_mem.r_valid_pct = 80;
    watchdog_follow_up(job, 1'b1, reused);

    // Data out: write responses are held once the first burst is written, so the result
    // waits for them while the expiry comes, and the whole payload may be written
    new_job(job, MaskHard, CW_NORMAL, 1'b0);
    expect_stop(job, CL_STATUS_TIMEOUT, ABORT_AT_DECODE, 0);
    launch(job);
    while (job.out_beats == 0 && cycle < job.submit_cycle + 16 * WatchdogUnit) @(posedge clk);
    u_mem.b_valid_pct = 0;
    void'(tb_check(job.out_beats != 0, "watchdog in data out: data out started"));
    expire_now(job);
    u_mem.b_valid_pct = 70;
    watchdog_follow_up(job, 1'b1, reused);
    release_quarantine();

    // Waiting for ring room: the outcome is decided, so the expiry changes nothing (R2)
    reader_hold = 1'b1;
    reg_read(CL_REG_DECODES, value);
    decodes_before = int'(value);
    launch_fresh(RING_ENTRIES);
    new_job(job, MaskHard, CW_NORMAL, 1'b0);
    launch(job);
    require(job, CL_STATUS_DELIVERED, CL_STEP_HARD, "expiry while waiting for ring room");
    wait_delivered_in_full_ring(job, decodes_before);
    expire_now(job);
    reader_hold = 1'b0;
    wait_done("watchdog while waiting for ring room");
    reg_write(CL_REG_WATCHDOG, 32'd0);
    follow_up(job, reused);
    wait_done("watchdog stages");
    $display("watchdog: the job after an expiry took the expired context %0d of 5 times, 3 of them forced",
             reused);
  endtask

  // The port opens and the shown request is taken. A job whose completion came first is let
  // back into the scoreboard for that one request, which counts as issued. The staging
  // counts of its context are kept for check_shown_hold.
  task automatic take_shown(tb_job job, string what);
    /* verilator no_inline_task */
    longint unsigned key;
    longint unsigned deadline;
    bit readmit;
    port_hold_beats = port_staged_beats[job.ctx_index];
    port_hold_ends = port_sense_ends[job.ctx_index];
    key = addr_key(job.address);
    readmit = job.completed && job.senses_seen == 0;
    if (readmit) begin
      live_by_addr[key] = job.index;
      stopped_by_addr.delete(key);
    end
    open_port();
    deadline = cycle + AbortBound;
    while (job.senses_seen == 0 && cycle < deadline) @(posedge clk);
    void'(tb_check_eq(job.senses_seen, 1, {what, ": requests of ", job.describe(),
                                           " taken once the port opened"}));
    if (readmit) begin
      live_by_addr.delete(key);
      stopped_by_addr[key] = job.index;
    end
  endtask

  task automatic test_watchdog();
    /* verilator no_inline_task */
    tb_job job;
    tb_job stuck;
    int stopped_count;
    bit shown;
    logic [31:0] value;
    cycle_budget = scaled_budget(400_000);
    reset_dut();
    configure(20);
    start_reader();
    tune_retry_vectors();
    set_retry_length(4, 4, 4);
    set_retry_limit(4);
    for (int t = 0; t < CL_PAGE_TYPES; t++) load_retry_table(t, 4, 1);
    log_internal_free = 1'b1;
    reg_write(CL_REG_WATCHDOG, 32'd1);

    // Queued behind a sense port that takes nothing. The expiry does not wait for the port,
    // and a request already shown stays on it and is taken once the port opens.
    u_sense.req_ready_pct = 0;
    new_job(job, MaskRetry, CW_NORMAL, 1'b1);
    expect_stop(job, CL_STATUS_TIMEOUT, ABORT_AT_SENSE, 0);
    launch(job);
    wait_fetched();
    repeat (2 * WatchdogUnit + 64 + 256) @(posedge clk);
    shown = sense_req_valid;
    progress(shown ? "watchdog with the job queued: expiry due, its sense request on the port" :
                 "watchdog with the job queued: expiry due, no sense request on the port");
    if (shown) begin
      job.ctx_index  = int'(sense_req.tag.job);
      job.generation = int'(sense_req.tag.gen);
      await_job(job, 4 * WatchdogUnit, "watchdog with the job queued, port closed");
      void'(tb_check(sense_req_valid, "shown sense request still on the port after the TIMEOUT"));
      take_shown(job, "watchdog with the job queued");
    end else begin
      open_port();
      await_job(job, 8 * WatchdogUnit, "watchdog with the job queued");
      void'(tb_check_eq(job.senses_seen, 0, "sense requests of a job expired while queued"));
    end

    // The sticky TIMEOUT bit drives irq_o through its mask and clears on W1C
    reg_read(CL_REG_IRQ_STATUS, value);
    void'(tb_check(value[3], "IRQ_STATUS.TIMEOUT after a TIMEOUT completion"));
    reg_write(CL_REG_IRQ_MASK, 32'h8);
    repeat (8) @(posedge clk);
    void'(tb_check_eq(irq, 1, "irq_o with TIMEOUT set and enabled"));
    reg_write(CL_REG_IRQ_STATUS, 32'h8);
    repeat (8) @(posedge clk);
    void'(tb_check_eq(irq, 0, "irq_o after TIMEOUT was cleared"));
    reg_write(CL_REG_IRQ_MASK, 32'h1);

    // A sense withheld past the watchdog while other jobs take and free contexts (R4)
    new_job(stuck, MaskRetry, CW_NORMAL, 1'b1);
    add_sense_fault(stuck, 0, SENSE_WITHHOLD);
    expect_stop(stuck, CL_STATUS_TIMEOUT, ABORT_AT_SENSE, 0);
    launch(stuck);
    await_job(stuck, 8 * WatchdogUnit, "watchdog with a sense withheld");
    // Rounds of 64 jobs queue for the engines far longer than one watchdog unit
    reg_write(CL_REG_WATCHDOG, 32'd0);
    /* verilator unroll_disable */
    for (int round = 0; round < 3; round++) begin
      launch_fresh(CL_JOBS);
      wait_done("watchdog with a sense withheld");
      reg_read(CL_REG_STATUS, value);
      void'(tb_check_eq(value[14:8], 1, "STATUS quarantined contexts with a sense withheld"));
    end
    u_sense.release_withheld();
    while (!u_sense.stream_idle() || u_sense.outstanding() != 0) repeat (64) @(posedge clk);
    progress("watchdog: withheld sense returned");
    repeat (2000) @(posedge clk);
    reg_read(CL_REG_STATUS, value);
    void'(tb_check_eq(value[14:8], 0, "STATUS quarantined contexts once the sense returned"));
    reg_write(CL_REG_WATCHDOG, 32'd1);

    // Inside an engine: a 20-iteration decode outlasts one watchdog unit
    long_hard_job(job);
    expect_stop(job, CL_STATUS_TIMEOUT, ABORT_AT_DECODE, 0);
    launch(job);
    await_job(job, 8 * WatchdogUnit, "watchdog in an engine");
    watchdog_stages();
    reg_write(CL_REG_WATCHDOG, 32'd1);

    // Expiry near a decode result, a sense result and an abort: either outcome of the race
    stopped_count = 0;
    /* verilator unroll_disable */
    for (int i = 0; i < 12; i++) begin
      new_job(job, (i % 3 == 1) ? MaskRetry : MaskHard, CW_NORMAL, i % 2 == 1);
      job.race = 1'b1;
      expect_stop(job, CL_STATUS_TIMEOUT, ABORT_AT_DECODE, 0);
      if (i % 3 == 1) begin
        u_sense.sense_min = 600 + 100 * i;
        u_sense.sense_max = u_sense.sense_min;
      end
      if (i % 3 == 2) begin
        add_sense_fault(job, 0, SENSE_WITHHOLD);
        job.words[0][16+:CL_STEPS] = 6'(MaskRetry);
        job.race_any_stop = 1'b1;
        expect_stop(job, CL_STATUS_TIMEOUT, ABORT_AT_SENSE, 0);
      end
      launch(job);
      if (i % 3 == 2) begin
        repeat (WatchdogUnit + 90 * i) @(posedge clk);
        abort_tag(job);
      end
      await_job(job, 8 * WatchdogUnit + 90 * i, $sformatf("watchdog race %0d", i));
      if (job.race_stopped) stopped_count++;
      u_sense.release_withheld();
    end
    u_sense.sense_min = 300;
    u_sense.sense_max = 1500;
    $display("watchdog: %0d of 12 expiries near a result stopped the job", stopped_count);

    // Off again: nothing expires
    reg_write(CL_REG_WATCHDOG, 32'd0);
    long_hard_job(job);
    launch(job);
    wait_done("watchdog");
    while (!u_sense.stream_idle()) @(posedge clk);
    repeat (2000) @(posedge clk);
    stop_reader();
    check_counters(1'b1);
  endtask

  // Memory errors

  task automatic arm_inject(int mem, int engine, bit double_bit, bit at_iter, int iter);
    /* verilator no_inline_task */
    reg_write(REG_ERR_INJECT, (32'(iter) << 8) | (32'(at_iter) << 6) | (32'(double_bit) << 5) |
              (32'(engine) << 4) | (32'(mem) << 1) | 32'h1);
  endtask

  // ERR_INJECT.MISSED: an iteration request retired because the decode never ran that
  // iteration (ARM clears without a flip)
  localparam int InjectMissedBit = 7;

  // A write with ARM clear withdraws a request that no write took
  task automatic disarm_inject();
    /* verilator no_inline_task */
    reg_write(REG_ERR_INJECT, 32'h0);
  endtask

  // Job of the last inject_job call and whether it took the flip
  tb_job inject_last_job;
  bit inject_last_taken;

  // Run the job alone with ERR_INJECT armed; once its completion is written, ARM tells
  // whether the flip went into this job, and the model is then told of the error. A
  // memory outside the engines takes the flip from the only job that writes it, and an
  // error there can add senses, so the model is told before the launch. Returns whether
  // the flip was taken.
  task automatic inject_job(tb_job job, int mem, bit double_bit, int kind, int decode,
                            int stop_iterations, int slack, output bit taken);
    /* verilator no_inline_task */
    logic [31:0] value;
    int tail_before;
    bit up_front;
    up_front = kind != MEM_FAULT_DECODE;
    job.mem_kind = kind;
    job.mem_decode = decode;
    job.mem_stop_iterations = stop_iterations;
    job.mem_target = mem;
    job.total_slack = slack;
    if (double_bit && up_front) job.mem_events = 1;
    job.members_ahead = double_bit && job.members.size() != 0;
    reader_hold = 1'b1;
    repeat (64) @(posedge clk);
    reg_read(CL_REG_CPL_TAIL, value);
    tail_before = int'(value[6:0]);
    launch(job);
    do begin
      repeat (64) @(posedge clk);
      reg_read(CL_REG_CPL_TAIL, value);
    end while (int'(value[6:0]) == tail_before);
    reg_read(REG_ERR_INJECT, value);
    taken = !value[0] && !value[InjectMissedBit];
    if (taken && !double_bit) expect_mem_corrected[mem]++;
    if (taken) begin
      reg_read(CL_REG_IRQ_STATUS, value);
      void'(tb_check(value[5], "IRQ_STATUS.INJECTED once the flip was taken"));
      void'(tb_check_eq(value[4], double_bit, "IRQ_STATUS.MEMORY after the flip"));
      reg_write(CL_REG_IRQ_STATUS, 32'h30);
      reg_read(CL_REG_IRQ_STATUS, value);
      void'(tb_check_eq(value[5:4], 0, "IRQ_STATUS.INJECTED and MEMORY after W1C"));
    end
    if (taken && double_bit && !up_front) begin
      job.mem_events = 1;
      expect_job(job);
      // In a stripe the member that took the flip is not known, so the fields that
      // depend on it are left out as for a stopped job
      if (job.members.size() != 0) begin
        job.aborted_check = 1'b1;
        job.result[RES_SENSES] = job.members.size();
      end
    end
    reader_hold = 1'b0;
    while (!job.completed) repeat (16) @(posedge clk);
    inject_last_job = job;
    inject_last_taken = taken;
  endtask

  // One flip into memory mem of engine until a job takes it, at most four jobs
  task automatic memory_case(int mem, int engine, bit double_bit, bit at_iter, int iter, string what);
    /* verilator no_inline_task */
    tb_job job;
    bit taken;
    int kind;
    int started;
    taken = 1'b0;
    kind = (mem == int'(CL_MEM_OUT)) ? MEM_FAULT_OUT : MEM_FAULT_DECODE;
    // Iterations the stopped decode had started: an APP or Q word written in iteration i is
    // read again in i, a SIGN or ROW word in i + 1, an LLR word during initialization
    case (mem)
      int'(CL_MEM_APP), int'(CL_MEM_Q): started = iter + 1;
      int'(CL_MEM_SIGN), int'(CL_MEM_ROW): started = iter + 2;
      default: started = 0;
    endcase
    /* verilator unroll_disable */
    for (int attempt = 0; attempt < 4 && !taken; attempt++) begin
      /* verilator unroll_disable */
      for (int pick = 0; pick < 40; pick++) begin
        new_job(job, MaskHard, CW_NORMAL, pick % 2 == 1);
        expect_job(job);
        if (!at_iter || job.result[RES_ITERATIONS] > iter + 1) break;
      end
      // Armed again for each job, because a missed iteration request is retired
      arm_inject(mem, engine, double_bit, at_iter, iter);
      inject_job(job, mem, double_bit, kind, 0, started, 0, taken);
    end
    void'(tb_check(taken, $sformatf("%s taken by one of four jobs", what)));
    if (!taken) disarm_inject();
  endtask

  // A double-bit error in a later column of the output buffer. The request is armed once
  // the engine's output pass of the job has handed over OutLateColumns columns (counted at
  // cl_top's dec_out handshake), so the flip lands in a word that data out reaches after
  // some bursts of the payload are written. The readout stops, the decode restarts and the
  // whole payload is written again.
  localparam int OutLateColumns = 20;

  task automatic memory_out_late();
    /* verilator no_inline_task */
    tb_job job;
    logic [31:0] value;
    int tail_before;
    int columns_before;
    bit taken;
    taken = 1'b0;
    /* verilator unroll_disable */
    for (int attempt = 0; attempt < 4 && !taken; attempt++) begin
      new_job(job, MaskHard, CW_NORMAL, 1'b0);
      job.mem_kind = MEM_FAULT_OUT;
      job.mem_target = int'(CL_MEM_OUT);
      reader_hold = 1'b1;
      repeat (64) @(posedge clk);
      reg_read(CL_REG_CPL_TAIL, value);
      tail_before = int'(value[6:0]);
      columns_before = dec_out_columns;
      launch(job);
      while (dec_out_columns < columns_before + OutLateColumns) @(posedge clk);
      arm_inject(int'(CL_MEM_OUT), 0, 1'b1, 1'b0, 0);
      progress($sformatf("memory: OUT armed %0d columns into the output pass",
                         dec_out_columns - columns_before));
      do begin
        repeat (64) @(posedge clk);
        reg_read(CL_REG_CPL_TAIL, value);
      end while (int'(value[6:0]) == tail_before);
      reg_read(REG_ERR_INJECT, value);
      taken = !value[0] && !value[InjectMissedBit];
      if (taken) begin
        job.mem_events = 1;
        expect_job(job);
        reg_write(CL_REG_IRQ_STATUS, 32'h30);
      end else begin
        disarm_inject();
      end
      reader_hold = 1'b0;
      await_job(job, 200_000, "double-bit error in a later column of OUT");
      if (taken) begin
        void'(tb_check_eq(job.result[RES_RESTARTS], 1,
                          "model restarts of a late double-bit error in OUT"));
        void'(tb_check(job.out_beats > CL_PAYLOAD_BEATS, $sformatf(
                       "%s: %0d data-out beats, so no burst was written before the restart",
                       job.describe(), job.out_beats)));
      end
    end
    void'(tb_check(taken, "double-bit error in a later column of OUT taken by one of four jobs"));
  endtask

  // A double-bit upset in the accumulator array once the rebuild's stream pass has begun, so
  // the check pass read the word clean. ERR_INJECT flips only writes and cannot reach this
  // case, so the testbench flips code bits 0 and 1 of the last column's word in the array.
  // The stream pass marks that column and cl_post must answer MEMORY, which the model gives
  // as an accumulator error found at the rebuild of a one-member stripe.
  task automatic memory_xor_upset();
    /* verilator no_inline_task */
`ifdef CL_GATE_XOR
    // The gate-level build has cl_xor as a netlist, whose array cannot be reached by name
    void'(tb_check(1'b0, "accumulator upset needs the RTL of cl_xor"));
`elsif CL_NO_XOR
`else
    localparam int XorUpsetBank = (CL_COLUMNS - 1) % 4;
    tb_job job;
    logic [31:0] value;
    logic [31:0] uncorrected_before;
    logic [31:0] uncorrected_after;
    int waited;
    int address;
    reg_read(REG_MEM_UNCORRECTED + 16'(4 * CL_MEM_XOR), uncorrected_before);
    xor_job(job, MaskXor, 1'b0, 1);
    job.mem_kind = MEM_FAULT_XOR;
    job.mem_decode = 1;
    job.mem_target = int'(CL_MEM_XOR);
    job.mem_events = 1;
    job.members_ahead = 1'b1;
    launch(job);
    require_reason(job, CL_STATUS_UNCORRECTABLE, CL_STEP_XOR, CL_REASON_MEMORY,
                   "accumulator upset after the check pass");
    waited = 0;
    while (!u_dut.rebuild_valid && waited < 200_000) begin
      @(posedge clk);
      waited++;
    end
    void'(tb_check(u_dut.rebuild_valid && u_dut.g_xor.u_xor.u_acc.pass_stream_q
                   && int'(u_dut.g_xor.u_xor.u_acc.pass_column_q) < CL_COLUMNS - 1,
                   "accumulator upset planted in the stream pass ahead of its last read"));
    address = int'(u_dut.g_xor.u_xor.pass_acc_q) * (CL_COLUMNS / 4) + (CL_COLUMNS - 1) / 4;
`ifdef CL_ASAP7_MACROS
    u_dut.g_xor.u_xor.u_acc.g_bank[XorUpsetBank].u_ram.u_ram.g_group[0].u_group.g_one_port.u_ram
        .g_macro.g_row[0].g_col[0].g_tile.u_macro.mem[address][1:0] ^= 2'b11;
`else
    u_dut.g_xor.u_xor.u_acc.g_bank[XorUpsetBank].u_ram.u_ram.g_group[0].u_group.g_one_port.u_ram
        .g_flop.mem_q[address][1:0] ^= 2'b11;
`endif
    await_job(job, 200_000, "accumulator upset after the check pass");
    repeat (8) @(posedge clk);
    reg_read(REG_MEM_UNCORRECTED + 16'(4 * CL_MEM_XOR), uncorrected_after);
    void'(tb_check_eq(uncorrected_after - uncorrected_before, 1,
                      "MEM_UNCORRECTED of XOR counts of an accumulator upset after the check pass"));
    reg_read(CL_REG_IRQ_STATUS, value);
    void'(tb_check(value[4], "IRQ_STATUS.MEMORY after an accumulator upset"));
    reg_write(CL_REG_IRQ_STATUS, 32'h10);
`endif
  endtask

  task automatic test_memory();
    /* verilator no_inline_task */
    tb_job job;
    bit taken;
    int engine;
    cycle_budget = scaled_budget(235_000);
    reset_dut();
    configure(12);
    start_reader();
    tune_retry_vectors();
    set_retry_length(4, 4, 4);
    set_retry_limit(4);
    for (int t = 0; t < CL_PAGE_TYPES; t++) load_retry_table(t, 4, 1);

    // Single-bit errors are corrected and counted
    engine = rng.range(0, 1);
    memory_case(int'(CL_MEM_LLR), engine, 1'b0, 1'b0, 0, "single-bit error in LLR");
    memory_case(int'(CL_MEM_APP), engine, 1'b0, 1'b1, 1, "single-bit error in APP");
    memory_case(int'(CL_MEM_Q), 1 - engine, 1'b0, 1'b1, 1, "single-bit error in Q");
    memory_case(int'(CL_MEM_SIGN), engine, 1'b0, 1'b1, 1, "single-bit error in SIGN");
    memory_case(int'(CL_MEM_ROW), 1 - engine, 1'b0, 1'b1, 1, "single-bit error in ROW");
    memory_case(int'(CL_MEM_OUT), 0, 1'b0, 1'b0, 0, "single-bit error in OUT");

    // Double-bit errors restart the decode once
    memory_case(int'(CL_MEM_LLR), engine, 1'b1, 1'b0, 0, "double-bit error in LLR");
    memory_case(int'(CL_MEM_APP), engine, 1'b1, 1'b1, 0, "double-bit error in APP at the first iteration");
    memory_case(int'(CL_MEM_Q), 1 - engine, 1'b1, 1'b1, 1, "double-bit error in Q");
    memory_case(int'(CL_MEM_SIGN), engine, 1'b1, 1'b1, 1, "double-bit error in SIGN");
    memory_case(int'(CL_MEM_ROW), 1 - engine, 1'b1, 1'b1, 1, "double-bit error in ROW");
    memory_case(int'(CL_MEM_OUT), 0, 1'b1, 1'b0, 0, "double-bit error in OUT");
    memory_out_late();

    // At the last iteration of a decode, found by the output pass
    taken = 1'b0;
    /* verilator unroll_disable */
    for (int attempt = 0; attempt < 4 && !taken; attempt++) begin
      long_hard_job(job);
      arm_inject(int'(CL_MEM_APP), attempt % 2, 1'b1, 1'b1, cfg_iter_limit - 1);
      inject_job(job, int'(CL_MEM_APP), 1'b1, MEM_FAULT_DECODE, 0, cfg_iter_limit, 0, taken);
    end
    void'(tb_check(taken, "double-bit error in APP at the last iteration taken"));
    if (!taken) disarm_inject();

    // A restart of a staged retry read loads its staging slot again, so the slot must
    // still hold the read (S3)
    begin
      int page_type;
      page_type = rng.range(0, CL_PAGE_TYPES - 1);
      load_retry_table(page_type, 4, 0);
      taken = 1'b0;
      /* verilator unroll_disable */
      for (int attempt = 0; attempt < 4 && !taken; attempt++) begin
        new_job(job, MaskRetry, CW_NORMAL, 1'b1, page_type);
        arm_inject(int'(CL_MEM_LLR), attempt % 2, 1'b1, 1'b0, 0);
        inject_job(job, int'(CL_MEM_LLR), 1'b1, MEM_FAULT_DECODE, 0, 0, 0, taken);
      end
      void'(tb_check(taken, "double-bit error in a staged retry read taken"));
      if (!taken) disarm_inject();
      void'(tb_check(reloaded_slots > 0, "a restart loaded its staging slot again"));
      load_retry_table(page_type, 4, 1);
    end

    // At the restart limit: HARD fails with MEMORY in its output buffer and RETRY delivers
    reg_write(CL_REG_RESTART_LIMIT, 32'd0);
    cfg_restart_limit = 0;
    new_job(job, MaskHard | MaskRetry, CW_NORMAL, 1'b0);
    arm_inject(int'(CL_MEM_OUT), 0, 1'b1, 1'b0, 0);
    inject_job(job, int'(CL_MEM_OUT), 1'b1, MEM_FAULT_OUT, 0, 0, 0, taken);
    require_reason(job, CL_STATUS_DELIVERED, CL_STEP_RETRY, CL_REASON_NONE, "restart limit");
    void'(tb_check(taken, "double-bit error at the restart limit taken"));
    reg_write(CL_REG_RESTART_LIMIT, 32'd2);
    cfg_restart_limit = 2;

    // Soft slot: the step's senses are repeated into a fresh slot
    set_retry_length(2, 2, 2);
    set_retry_limit(2);
    foreach (scratch_offsets[l]) scratch_offsets[l] = -1;
    for (int t = 0; t < CL_PAGE_TYPES; t++) set_retry_entry(t, 1, scratch_offsets);
    /* verilator unroll_disable */
    for (int d = 0; d < 2; d++) begin
      taken = 1'b0;
      /* verilator unroll_disable */
      for (int attempt = 0; attempt < 2 && !taken; attempt++) begin
        new_stressed_job(job, MaskSoft2, CW_NORMAL, 170.0, 0.0);
        arm_inject(int'(CL_MEM_SOFT), 0, d == 1, 1'b0, 0);
        inject_job(job, int'(CL_MEM_SOFT), d == 1, MEM_FAULT_SOFT, 0, 0, 0, taken);
      end
      void'(tb_check(taken, $sformatf("%s-bit error in a soft slot taken", d == 1 ? "double" : "single")));
    end

    // XOR accumulator, and an LLR error in a member decode while later members are staged:
    // the step fails with MEMORY without a restart
    if (CL_XOR_EN) begin
      taken = 1'b0;
      /* verilator unroll_disable */
      for (int attempt = 0; attempt < 2 && !taken; attempt++) begin
        xor_job(job, MaskXor, 1'b0, 4);
        arm_inject(int'(CL_MEM_LLR), attempt, 1'b1, 1'b0, 0);
        inject_job(job, int'(CL_MEM_LLR), 1'b1, MEM_FAULT_DECODE, 0, 0, 0, taken);
        // Which member took it depends on the engine it ran on, so only the outcome is
        // compared: status, step XOR, reason MEMORY, no restart
        if (taken) void'(tb_check(job.completed && job.result[RES_REASON] == int'(CL_REASON_MEMORY),
                                  "model reason of an XOR member memory error"));
      end
      void'(tb_check(taken, "double-bit error in an XOR member decode taken"));
      /* verilator unroll_disable */
      for (int d = 0; d < 2; d++) begin
        xor_job(job, MaskXor, 1'b0, 3);
        arm_inject(int'(CL_MEM_XOR), 0, d == 1, 1'b0, 0);
        // The first accumulation takes the flip and the second one finds it
        inject_job(job, int'(CL_MEM_XOR), d == 1, MEM_FAULT_XOR, 1, 0, 0, taken);
        void'(tb_check(taken, $sformatf("%s-bit error in an XOR accumulator taken",
                                        d == 1 ? "double" : "single")));
      end

      // A one-member stripe: the only accumulation takes the flip and the rebuild reads the
      // word in its check pass and again in its stream pass, yet the word counts once
      /* verilator unroll_disable */
      for (int d = 0; d < 2; d++) begin
        logic [31:0] corrected_before;
        logic [31:0] uncorrected_before;
        logic [31:0] corrected_after;
        logic [31:0] uncorrected_after;
        reg_read(REG_MEM_CORRECTED + 16'(4 * CL_MEM_XOR), corrected_before);
        reg_read(REG_MEM_UNCORRECTED + 16'(4 * CL_MEM_XOR), uncorrected_before);
        xor_job(job, MaskXor, 1'b0, 1);
        arm_inject(int'(CL_MEM_XOR), 0, d == 1, 1'b0, 0);
        inject_job(job, int'(CL_MEM_XOR), d == 1, MEM_FAULT_XOR, 1, 0, 0, taken);
        void'(tb_check(taken, $sformatf("%s-bit error in the accumulator of a one-member stripe taken",
                                        d == 1 ? "double" : "single")));
        if (d == 1) require_reason(job, CL_STATUS_UNCORRECTABLE, CL_STEP_XOR, CL_REASON_MEMORY,
                                   "double-bit error in the accumulator of a one-member stripe");
        else require(job, CL_STATUS_DELIVERED, CL_STEP_XOR, "single-bit error in the accumulator of a one-member stripe");
        repeat (8) @(posedge clk);
        reg_read(REG_MEM_CORRECTED + 16'(4 * CL_MEM_XOR), corrected_after);
        reg_read(REG_MEM_UNCORRECTED + 16'(4 * CL_MEM_XOR), uncorrected_after);
        void'(tb_check_eq(corrected_after - corrected_before, d == 1 ? 0 : 1,
                          $sformatf("MEM_CORRECTED of XOR counts of a %s-bit accumulator word read by the rebuild",
                                    d == 1 ? "double" : "single")));
        void'(tb_check_eq(uncorrected_after - uncorrected_before, d == 1 ? 1 : 0,
                          $sformatf("MEM_UNCORRECTED of XOR counts of a %s-bit accumulator word read by the rebuild",
                                    d == 1 ? "double" : "single")));
      end
      memory_xor_upset();
    end

    wait_done("memory");
    stop_reader();
    check_counters(1'b1);
  endtask

  task automatic run_test(string name);
    /* verilator no_inline_task */
    case (name)
      "smoke": test_smoke();
      "hard_retry": test_hard_retry();
      "erased": test_erased();
      "errors": test_errors();
      "ring_full": test_ring_full();
      "retry_long_sense": test_retry_long_sense();
      "random": test_random();
      "random_stops": test_random(1'b1);
      "reset_mid": test_reset_mid();
      "regs": test_regs();
      "soft": test_soft();
      "valley": test_valley();
      "soft_errors": test_soft_errors();
      "soft_slots": test_soft_slots();
      "soft_wrong": test_soft_wrong();
      "latency": test_latency();
      "retry_exhausted": test_retry_exhausted();
      "xor": test_xor();
      "abort": test_abort();
      "watchdog": test_watchdog();
      "memory": test_memory();
      "abort_port": test_abort_port();
      "list_error": test_list_error();
      "stall_abort": test_stall_abort();
      "xor_abort": test_xor_abort();
      default: run_cov_test(name);
    endcase
  endtask
