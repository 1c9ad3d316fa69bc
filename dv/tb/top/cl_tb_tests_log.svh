// Error log entries of several sources at once, checked field by field and in order

  localparam logic [31:0] LlrRefused = 32'h0008_0000;

  // LLR words for refused writes, a new one each time so every code 11 entry differs
  int log_llr_next;

  function automatic logic [15:0] next_refused_llr();
    logic [15:0] addr;
    addr = llr_addr(log_llr_next % CL_DIES, (log_llr_next / CL_DIES) % CL_PAGE_TYPES, 2);
    log_llr_next++;
    return addr;
  endfunction

  task automatic refuse_quietly(logic [15:0] addr, logic [31:0] data);
    /* verilator no_inline_task */
    reg_write(addr, data);
    refused_writes++;
    expect_refusal_log(addr);
  endtask

  // A refused write while other sources may log: nothing pops the log meanwhile, so the
  // read right after the write must count one entry more than the read before it, or show
  // the overflow bit when the log was full
  task automatic refuse_counted(logic [15:0] addr, logic [31:0] data, string what);
    /* verilator no_inline_task */
    logic [31:0] count_before;
    logic [31:0] count_after;
    reg_read(CL_REG_ERRLOG_COUNT, count_before);
    refuse_quietly(addr, data);
    reg_read(CL_REG_ERRLOG_COUNT, count_after);
    if (int'(count_before[6:0]) < int'(CL_ERRLOG_ENTRIES))
      void'(tb_check(count_after[6:0] > count_before[6:0], $sformatf(
                     "ERRLOG_COUNT 0x%08h right after %s, 0x%08h before it", count_after, what,
                     count_before)));
    else
      void'(tb_check(count_after[31], $sformatf("ERRLOG_COUNT 0x%08h right after %s into a full log",
                                                count_after, what)));
  endtask

  // Refusals from processes of their own while jobs run, at most limit rounds each so that
  // the log does not fill: one at random gaps, and one timed to the events that the ports
  // show as they are logged
  bit log_refuser_run;
  int log_refuser_busy;
  int log_refuser_count;

  task automatic log_refuser(int limit);
    /* verilator no_inline_task */
    /* verilator unroll_disable */
    for (int round = 0; round < limit && log_refuser_run; round++) begin
      case (rng.range(0, 3))
        0: refuse_counted(next_refused_llr(), LlrRefused, "an LLR refusal during traffic");
        1: refuse_quietly(CL_REG_ITER_LIMIT, 32'd21);
        2: refuse_quietly(CL_REG_RETRY_LENGTH, 32'h0001_0100);
        default: begin
          refuse_quietly(next_refused_llr(), LlrRefused);
          refuse_quietly(CL_REG_RETRY_LIMIT, 32'd0);
        end
      endcase
      log_refuser_count++;
      repeat (rng.range(0, 400)) @(posedge clk);
    end
    log_refuser_busy--;
  endtask

  // The last beat of a failed response shown on the sense stream, or an error response
  // taken on the buffer port, is followed at once by a refusal
  task automatic log_chaser(int limit);
    /* verilator no_inline_task */
    int fired;
    fired = 0;
    /* verilator unroll_disable */
    while (fired < limit && log_refuser_run) begin
      @(posedge clk);
      if ((sense_tvalid && sense_tlast && sense_tuser.status != CL_SENSE_OK) ||
          (m_axi_bvalid && m_axi_bready && m_axi_bresp[1]) || (m_axi_rvalid && m_axi_rready && m_axi_rresp[1])) begin
        refuse_quietly(next_refused_llr(), LlrRefused);
        log_refuser_count++;
        fired++;
      end
    end
    log_refuser_busy--;
  endtask

  task automatic start_refuser(int limit);
    /* verilator no_inline_task */
    log_refuser_run = 1'b1;
    log_refuser_busy = 2;
    fork
      log_refuser(limit);
      log_chaser(limit);
    join_none
  endtask

  task automatic stop_refuser();
    /* verilator no_inline_task */
    log_refuser_run = 1'b0;
    while (log_refuser_busy != 0) @(posedge clk);
  endtask

  // Jobs that log from every unit source, posted with fetching off so the descriptors are
  // fetched back to back once it is turned on: bad descriptors (cl_sched), failed, short and
  // long responses of a first retry read (cl_sense), AXI errors on a HARD input and erased
  // pages (cl_dmem), data-out write errors and a miscorrection (cl_post)
  task automatic log_batch(int bad_count, int sense_count, int load_count, int out_count, int miscorrect_count,
                           int erased_count);
    /* verilator no_inline_task */
    tb_job job;
    int bad_left;
    int sense_left;
    int load_left;
    int out_left;
    int miscorrect_left;
    int erased_left;
    int variant;
    sense_fault_e faults[7];
    // One-beat failures often, so that several responses end in adjacent cycles
    faults = '{SENSE_FAIL_FIRST, SENSE_FAIL_MID, SENSE_FAIL_FIRST, SENSE_FAIL_LAST, SENSE_SHORT, SENSE_FAIL_FIRST,
               SENSE_LONG};
    bad_left = bad_count;
    sense_left = sense_count;
    load_left = load_count;
    out_left = out_count;
    miscorrect_left = miscorrect_count;
    erased_left = erased_count;
    variant = rng.range(0, 5);
    reg_write(CL_REG_CTRL, 32'h0);
    /* verilator unroll_disable */
    while (bad_left + sense_left + load_left + out_left + miscorrect_left + erased_left != 0) begin
      int pick;
      pick = rng.range(0, 5);
      if (pick == 0 && bad_left != 0) begin
        new_job(job, MaskHard | MaskRetry, CW_NORMAL, 1'b0);
        case (variant % 6)
          0: job.words[0][22 + rng.range(0, 9)] = 1'b1;
          1: job.words[1][7:6] = 2'd3;
          2: job.words[0][21:16] = '0;
          3: job.words[4][4:0] = 5'(8 * rng.range(1, 3));
          4: job.words[3][4:0] = 5'(8 * rng.range(1, 3));
          default: begin
            // Several checks fail at once
            job.words[1][7:6] = 2'd3;
            job.words[4][4:0] = 5'd8;
            job.words[7][rng.range(0, 31)] = 1'b1;
          end
        endcase
        variant++;
        launch(job);
        if (job.result[RES_STATUS] != int'(CL_STATUS_BAD_DESCRIPTOR))
          $fatal(1, "setup of a bad descriptor: model gives %s", status_name(job.result[RES_STATUS]));
        bad_left--;
      end else if (pick == 1 && sense_left != 0) begin
        new_job(job, MaskRetry, CW_NORMAL, 1'b1);
        add_sense_fault(job, 0, faults[sense_left % 7]);
        launch(job);
        require(job, CL_STATUS_UNCORRECTABLE, CL_STEP_RETRY, "a failed first retry read");
        sense_left--;
      end else if (pick == 2 && load_left != 0) begin
        new_job(job, MaskHard, CW_NORMAL, 1'b0);
        job.hard_load_error = 1'b1;
        launch(job);
        require(job, CL_STATUS_UNCORRECTABLE, CL_STEP_HARD, "a HARD input read error");
        load_left--;
      end else if (pick == 3 && out_left != 0) begin
        new_job(job, MaskHard, CW_NORMAL, 1'b0);
        job.out_write_error = 1'b1;
        launch(job);
        require(job, CL_STATUS_DELIVERY_ERROR, CL_STEP_HARD, "a data-out write error");
        out_left--;
      end else if (pick == 4 && miscorrect_left != 0) begin
        new_job(job, MaskHard, CW_BAD_CRC, 1'b0);
        launch(job);
        require(job, CL_STATUS_UNCORRECTABLE, CL_STEP_HARD, "a miscorrection");
        miscorrect_left--;
      end else if (pick == 5 && erased_left != 0) begin
        new_job(job, MaskRetry, CW_ERASED, 1'b0);
        launch(job);
        require(job, CL_STATUS_ERASED, CL_STEP_RETRY, "an erased page");
        erased_left--;
      end
    end
  endtask

  // Turn fetching on with refusals right behind it, while the descriptors are fetched
  task automatic log_batch_go(int refusals);
    /* verilator no_inline_task */
    reg_write(CL_REG_CTRL, 32'h1);
    /* verilator unroll_disable */
    for (int i = 0; i < refusals; i++) refuse_quietly(next_refused_llr(), LlrRefused);
  endtask

  task automatic log_batch_end(string what);
    /* verilator no_inline_task */
    wait_done(what);
    while (u_sense.spurious_budget != 0) @(posedge clk);
    repeat (2000) @(posedge clk);
  endtask

  task automatic test_errlog();
    /* verilator no_inline_task */
    logic [31:0] value;
    int filled;
    int refusals_kept;
    cycle_budget = scaled_budget(70_000);
    reset_dut();
    log_exact = 1'b1;
    log_llr_next = 0;
    log_refuser_count = 0;
    configure(8);
    start_reader();
    tune_retry_vectors();
    set_retry_length(4, 4, 4);
    set_retry_limit(4);
    for (int t = 0; t < CL_PAGE_TYPES; t++) load_retry_table(t, 4, 2);

    // A refusal into an empty, quiet log is counted and popped by the very next access
    refuse_quietly(CL_REG_RETRY_LIMIT, 32'd33);
    regbus::read_check(CL_REG_ERRLOG_COUNT, 1, '1, "ERRLOG_COUNT right after a refusal");
    reg_read(CL_REG_ERRLOG_DATA, value);
    take_log_entry(value, "ERRLOG_DATA after a refusal");
    refuse_quietly(CL_REG_DESC_TAIL, 32'd65);
    reg_read(CL_REG_ERRLOG_DATA, value);
    take_log_entry(value, "ERRLOG_DATA right after a refusal");
    refuse_quietly(CL_REG_ERR_INJECT, 32'h0000_1401);
    refuse_quietly(llr_addr(3, 1, 0), 32'h8000_0000);
    reg_read(CL_REG_ERRLOG_DATA, value);
    take_log_entry(value, "ERRLOG_DATA right after two refusals, first");
    reg_read(CL_REG_ERRLOG_DATA, value);
    take_log_entry(value, "ERRLOG_DATA right after two refusals, second");
    regbus::read_check(CL_REG_ERRLOG_DATA, 0, '1, "ERRLOG_DATA after the first refusals");
    reg_write(CL_REG_REG_ERROR, '1);

    // Every unit source and the register block at once, short senses arriving together,
    // and responses of unknown tags in between; the log keeps every entry
    u_sense.sense_min = 150;
    u_sense.sense_max = 250;
    u_sense.tvalid_pct = 100;
    u_sense.spurious_pct = 50;
    log_batch(6, 7, 2, 2, 1, 2);
    refuse_quietly(CL_REG_DESC_RING + 16'(32 * 0 + 12), 32'hDEAD_0000);
    u_sense.inject_spurious(3);
    log_batch_go(4);
    start_refuser(8);
    log_batch_end("sources at once");
    stop_refuser();
    drain_log_exact("sources at once");
    reg_write(CL_REG_REG_ERROR, '1);

    // Double-bit errors in four memories, one request after the other, with refusals beside
    // them and a failing batch after them, all read together; each stopped decode logs code 9
    // with its memory
    start_refuser(8);
    begin
      int memories[4];
      bit at_iter[4];
      int iter[4];
      memories = '{int'(CL_MEM_LLR), int'(CL_MEM_APP), int'(CL_MEM_Q), int'(CL_MEM_OUT)};
      at_iter = '{1'b0, 1'b1, 1'b1, 1'b0};
      iter = '{0, 0, 1, 0};
      foreach (memories[i]) begin
        memory_case(memories[i], i % 2, 1'b1, at_iter[i], iter[i],
                    $sformatf("double-bit error in memory %0d", memories[i]));
        if (inject_last_taken) begin
          tb_job job;
          job = inject_last_job;
          /* verilator unroll_disable */
          for (int e = 0; e < job.result[RES_MEM_UNCORRECTED]; e++)
            expect_log_entry(LOG_BAG, CL_LOG_MEM_UNCORRECTED, 17'(memories[i]), '1, job, '0, '0,
                             $sformatf("double-bit error in memory %0d of %s", memories[i], job.describe()));
        end
      end
    end
    stop_refuser();
    log_batch(3, 3, 1, 1, 0, 1);
    u_sense.inject_spurious(1);
    log_batch_go(2);
    log_batch_end("memory errors");
    drain_log_exact("memory errors");
    reg_write(CL_REG_REG_ERROR, '1);

    // A log filled by refusals drops what every source logs next. The refusal that
    // overflows it sets the bit before the next access; once the bit is cleared, the
    // drops of the other sources set it again.
    /* verilator unroll_disable */
    for (int i = 0; i < CL_ERRLOG_ENTRIES; i++) begin
      refuse_quietly(next_refused_llr(), LlrRefused);
      regbus::read_check(CL_REG_ERRLOG_COUNT, i + 1, '1, $sformatf("ERRLOG_COUNT right after refusal %0d", i));
    end
    refuse_quietly(next_refused_llr(), LlrRefused);
    regbus::read_check(CL_REG_ERRLOG_COUNT, 32'h8000_0000 | CL_ERRLOG_ENTRIES, '1,
                       "ERRLOG_COUNT right after the refusal that overflows the log");
    reg_write(CL_REG_ERRLOG_COUNT, 32'h8000_0000);
    regbus::read_check(CL_REG_ERRLOG_COUNT, CL_ERRLOG_ENTRIES, '1, "ERRLOG_COUNT with the overflow cleared");
    log_batch(3, 4, 1, 1, 1, 1);
    u_sense.inject_spurious(2);
    log_batch_go(2);
    log_batch_end("full log");
    regbus::read_check(CL_REG_ERRLOG_COUNT, 32'h8000_0000 | CL_ERRLOG_ENTRIES, '1,
                       "ERRLOG_COUNT after other sources logged into a full log");
    // The 64 kept are the first 64 refusals in order, so the 65th and every entry of the
    // other sources were dropped
    refusals_kept = log_matched[LOG_REGS];
    drain_log_exact("full log");
    void'(tb_check_eq(log_matched[LOG_REGS] - refusals_kept, CL_ERRLOG_ENTRIES, "refusals kept in the full log"));
    reg_write(CL_REG_ERRLOG_COUNT, 32'h8000_0000);
    regbus::read_check(CL_REG_ERRLOG_COUNT, 0, '1, "ERRLOG_COUNT once the full log is drained and cleared");
    reg_write(CL_REG_REG_ERROR, '1);

    // A nearly full log meets every source at once: each source keeps its first entries
    // and drops the rest, and the overflow bit is set
    filled = int'(CL_ERRLOG_ENTRIES) - 6;
    /* verilator unroll_disable */
    for (int i = 0; i < filled; i++) refuse_quietly(next_refused_llr(), LlrRefused);
    log_batch(4, 7, 2, 2, 1, 2);
    u_sense.inject_spurious(2);
    log_batch_go(3);
    start_refuser(8);
    log_batch_end("nearly full log");
    stop_refuser();
    drain_log_exact("nearly full log");
    reg_write(CL_REG_ERRLOG_COUNT, 32'h8000_0000);
    regbus::read_check(CL_REG_ERRLOG_COUNT, 0, '1, "ERRLOG_COUNT once the nearly full log is drained");
    reg_write(CL_REG_REG_ERROR, '1);
    begin
      string codes;
      codes = "";
      foreach (log_popped[c]) if (log_popped[c] != 0) codes = {codes, $sformatf(" %0d:%0d", c, log_popped[c])};
      $display("errlog: %0d entries matched (by code%s), %0d dropped, %0d refusals", log_entries_matched, codes,
               log_entries_dropped, refused_writes);
      $display("errlog: %0d sense ends within 4 cycles of another, %0d refusals within 8 cycles of a sense end or AXI error",
               log_sense_ends_close, log_refusals_close);
    end

    stop_reader();
    check_counters(1'b1);
  endtask

  task automatic run_log_test(string name);
    /* verilator no_inline_task */
    case (name)
      "errlog": test_errlog();
      default: $fatal(1, "unknown test %s", name);
    endcase
  endtask
