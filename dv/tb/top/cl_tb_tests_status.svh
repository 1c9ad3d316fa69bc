// STATUS job counts and the release of held contexts, checked at the ports

  // Figures of the Interface page (Job counts)
  localparam int StatusLag = 2;
  localparam int SenseHoldLag = 8;
  localparam int QueueHoldLag = 8;
  localparam int FetchLag = 8;
  localparam int StagingBursts = (CL_CW_BEATS + 15) / 16;

  // Ring pointers seen so far, unwrapped
  int status_fetched;
  int status_written;
  int status_samples;

  // Last beat of each sense response and each write response, for the end of a sense hold
  int sense_ends;
  longint unsigned sense_end_cycle;
  int write_responses;
  longint unsigned write_response_cycle;

  always @(posedge clk) begin
    if (rst_n && sense_tvalid && sense_tready && sense_tlast) begin
      sense_ends++;
      sense_end_cycle = cycle;
    end
    if (rst_n && m_axi_bvalid && m_axi_bready) begin
      write_responses++;
      write_response_cycle = cycle;
    end
  end

  // A read with the cycles it started and returned in; the block serves it in between
  task automatic timed_read(input logic [15:0] addr, output logic [31:0] value,
                            output longint unsigned from, output longint unsigned upto);
    /* verilator no_inline_task */
    from = cycle;
    reg_read(addr, value);
    upto = cycle;
  endtask

  function automatic int unwrap(int total, logic [31:0] pointer);
    return total + ((int'(pointer[6:0]) - total) & 127);
  endfunction

  task automatic read_fetched(output longint unsigned from, output longint unsigned upto);
    /* verilator no_inline_task */
    logic [31:0] value;
    timed_read(CL_REG_DESC_HEAD, value, from, upto);
    status_fetched = unwrap(status_fetched, value);
  endtask

  task automatic read_written(output longint unsigned from, output longint unsigned upto);
    /* verilator no_inline_task */
    logic [31:0] value;
    timed_read(CL_REG_CPL_TAIL, value, from, upto);
    status_written = unwrap(status_written, value);
  endtask

  // STATUS between two reads of each ring pointer. The read counts every fetch and
  // completion that the reads before it showed and none that the reads after it did not.
  task automatic status_between(output int active, output int quarantined, input string what);
    /* verilator no_inline_task */
    logic [31:0] value;
    longint unsigned from;
    longint unsigned upto;
    int written_before;
    int fetched_before;
    read_written(from, upto);
    written_before = status_written;
    read_fetched(from, upto);
    fetched_before = status_fetched;
    timed_read(CL_REG_STATUS, value, from, upto);
    active = int'(value[6:0]);
    quarantined = int'(value[14:8]);
    read_fetched(from, upto);
    read_written(from, upto);
    status_samples++;
    void'(tb_check(active >= fetched_before - status_written && active <= status_fetched - written_before,
                   $sformatf("%s: STATUS shows %0d active jobs between fetches %0d..%0d and completions %0d..%0d",
                             what, active, fetched_before, status_fetched, written_before, status_written)));
  endtask

  task automatic expect_counts(int active_min, int active_max, int quarantined_min, int quarantined_max,
                               string what);
    /* verilator no_inline_task */
    int active;
    int quarantined;
    status_between(active, quarantined, what);
    void'(tb_check(active >= active_min && active <= active_max,
                   $sformatf("%s: %0d active jobs, expected %0d to %0d", what, active, active_min, active_max)));
    void'(tb_check(quarantined >= quarantined_min && quarantined <= quarantined_max,
                   $sformatf("%s: %0d quarantined contexts, expected %0d to %0d",
                             what, quarantined, quarantined_min, quarantined_max)));
  endtask

  // Wait until CPL_TAIL shows this many completions
  task automatic await_written(int count, string what);
    /* verilator no_inline_task */
    longint unsigned from;
    longint unsigned upto;
    longint unsigned deadline;
    deadline = cycle + 200_000;
    do begin
      read_written(from, upto);
    end while (status_written < count && cycle < deadline);
    if (status_written < count) tb_fail($sformatf("%s: CPL_TAIL stays at %0d", what, status_written));
  endtask

  // Sense hold: the context stays quarantined until the withheld response has been staged
  task automatic sense_hold_case();
    /* verilator no_inline_task */
    tb_job job;
    longint unsigned from;
    longint unsigned upto;
    logic [31:0] value;
    int ends_before;
    int responses_before;
    bit freed;

    new_job(job, MaskRetry, CW_NORMAL, 1'b1);
    add_sense_fault(job, 0, SENSE_WITHHOLD);
    expect_stop(job, CL_STATUS_ABORTED, ABORT_AT_SENSE, 0);
    launch(job);
    while (job.senses_seen == 0) @(posedge clk);
    expect_counts(1, 1, 0, 0, "RETRY job with its sense withheld");
    abort_tag(job);
    await_written(status_written + 1, "aborted job with a sense outstanding");
    expect_counts(0, 0, 1, 1, "aborted job with a sense outstanding");
    repeat (3000) @(posedge clk);
    expect_counts(0, 0, 1, 1, "aborted job with a sense outstanding, 3000 cycles on");

    // Nothing else moves, so the released response and its staging bursts are the only
    // ones; the hold ends once both are done
    ends_before = sense_ends;
    responses_before = write_responses;
    u_sense.release_withheld();
    freed = 1'b0;
    while (!freed) begin
      bit staged;
      longint unsigned staged_cycle;
      timed_read(CL_REG_STATUS, value, from, upto);
      staged = sense_ends > ends_before && write_responses >= responses_before + StagingBursts
          && u_mem.writes_outstanding == 0;
      staged_cycle = (sense_end_cycle > write_response_cycle) ? sense_end_cycle : write_response_cycle;
      if (!staged || upto <= staged_cycle) begin
        void'(tb_check(value[14:8] == 1, $sformatf(
                       "STATUS shows %0d quarantined contexts before the withheld response was staged",
                       value[14:8])));
      end else if (from >= staged_cycle + SenseHoldLag) begin
        void'(tb_check(value[14:8] == 0, $sformatf(
                       "STATUS shows %0d quarantined contexts %0d cycles after the withheld response was staged",
                       value[14:8], from - staged_cycle)));
        freed = 1'b1;
      end
    end
    await_job(job, 4 * WatchdogUnit, "status_counts");
  endtask

  task automatic test_status_counts();
    /* verilator no_inline_task */
    tb_job job;
    logic [31:0] value;
    cycle_budget = scaled_budget(240_000);
    reset_dut();
    configure(20);
    start_reader();
    set_retry_length(4, 4, 4);
    set_retry_limit(4);
    status_fetched = 0;
    status_written = 0;
    status_samples = 0;
    expect_counts(0, 0, 0, 0, "after reset");

    // Plain jobs, sampled while they run; none holds a context
    /* verilator unroll_disable */
    for (int round = 0; round < 2; round++) begin
      /* verilator unroll_disable */
      for (int i = 0; i < 8; i++) begin
        new_job(job, (i % 3 == 0) ? (MaskHard | MaskRetry) : MaskHard, CW_NORMAL, i % 3 == 0);
        launch(job);
      end
      while (live_count != 0) expect_counts(0, CL_JOBS, 0, 0, "jobs running");
    end
    expect_counts(0, 0, 0, 0, "all jobs completed");

    sense_hold_case();

    wait_done("status_counts");
    while (!u_sense.stream_idle() || u_sense.outstanding() != 0) repeat (64) @(posedge clk);
    repeat (2000) @(posedge clk);
    reg_read(CL_REG_STATUS, value);
    void'(tb_check_eq(value[16], 1, "STATUS idle at the end"));
    $display("status_counts: %0d STATUS reads checked against the ring pointers", status_samples);
    stop_reader();
    check_counters(1'b1);
  endtask

  // First read of each address on the AXI manager, for the stripe list reads
  longint unsigned first_read[longint unsigned];

  always @(posedge clk) begin
    if (rst_n && m_axi_arvalid && m_axi_arready && !first_read.exists(longint'(m_axi_araddr)))
      first_read[longint'(m_axi_araddr)] = cycle;
  end

  function automatic bit list_read(tb_job job);
    return first_read.exists(longint'(job.list_addr));
  endfunction

  // Cycle at which the job ahead sends its first soft sense request (for a lane, reads its
  // stripe list) or completes, watched from now on
  longint unsigned ahead_moved;

  task automatic watch_moves(tb_job job, bit lane);
    /* verilator no_inline_task */
    int seen;
    seen = job.senses_seen;
    ahead_moved = 0;
    fork
      begin
        while ((lane ? !list_read(job) : job.senses_seen == seen) && !job.completed) @(posedge clk);
        ahead_moved = cycle;
      end
    join_none
  endtask

  task automatic waiting_job(output tb_job job, input bit lane);
    /* verilator no_inline_task */
    if (lane) xor_job(job, MaskXor, 1'b0, 3);
    else new_stressed_job(job, MaskSoft2, CW_NORMAL, 170.0, 0.0);
  endtask

  function automatic bit still_waits(tb_job job, bit lane);
    return lane ? !list_read(job) : job.senses_seen == 0;
  endfunction

  // Slot or lane hold: the four soft slots (or two XOR lanes) are held by SOFT2 (XOR) jobs
  // with a sense withheld each, and jobs ahead, dropped and behind wait for one in that
  // order. With every other context quarantined, the aborted job's context is the only one
  // a new descriptor could take.
  task automatic hold_test(bit lane);
    /* verilator no_inline_task */
    tb_job holders[$];
    tb_job ahead;
    tb_job dropped;
    tb_job behind;
    tb_job next[2];
    tb_job last;
    nand_addr_t withheld[$];
    int holder_count;
    int quarantined_jobs;
    int fetched_before;
    int ends_before;
    int quarantined;
    longint unsigned from;
    longint unsigned upto;
    longint unsigned deadline;
    logic [31:0] value;
    bit released;
    int written_before;
    longint unsigned holder_written;
    longint unsigned held_until;
    string name;

    name = lane ? "xor_hold" : "soft_hold";
    holder_count = lane ? cl_job_pkg::CL_XOR_LANES : CL_SOFT_SLOTS;
    cycle_budget = scaled_budget(90_000);
    reset_dut();
    soft_setup(12);
    start_reader();
    if (lane && !CL_XOR_EN) $fatal(1, "test xor_hold needs a build with XOR");
    first_read.delete();
    status_fetched = 0;
    status_written = 0;
    status_samples = 0;
    quarantined_jobs = CL_JOBS - holder_count - 3;
    quarantine_contexts(quarantined_jobs);
    read_fetched(from, upto);
    read_written(from, upto);

    // Holders
    for (int i = 0; i < holder_count; i++) begin
      tb_job job;
      if (lane) begin
        xor_job(job, MaskXor, 1'b0, 3);
        launch(job);
        u_sense.set_plan(job.members[0], '{SENSE_WITHHOLD});
        withheld.push_back(job.members[0]);
      end else begin
        int n;
        new_stressed_job(job, MaskSoft2, CW_NORMAL, 170.0, 0.0);
        expect_job(job);
        n = sense_index(job, CL_ROLE_SOFT_MINUS1, 0);
        if (n < 0) $fatal(1, "setup of soft_hold: %s has no soft sense", job.describe());
        add_sense_fault(job, n, SENSE_WITHHOLD);
        launch(job);
        withheld.push_back(job.address);
      end
      holders.push_back(job);
    end
    while (u_sense.withheld < quarantined_jobs + holder_count) @(posedge clk);

    // Waiting jobs, each posted once the one before it has waited a while
    waiting_job(ahead, lane);
    launch(ahead);
    wait_fetched();
    repeat (500) @(posedge clk);
    waiting_job(dropped, lane);
    expect_stop(dropped, CL_STATUS_ABORTED, ABORT_AT_SENSE, 0);
    launch(dropped);
    wait_fetched();
    repeat (500) @(posedge clk);
    waiting_job(behind, lane);
    launch(behind);
    wait_fetched();
    repeat (500) @(posedge clk);
    void'(tb_check(still_waits(ahead, lane) && still_waits(dropped, lane) && still_waits(behind, lane),
                   "the three later jobs wait"));
    expect_counts(holder_count + 3, holder_count + 3, quarantined_jobs, quarantined_jobs,
                  "all held, three jobs waiting");

    // The dropped job completes and keeps its context while the job ahead waits
    abort_tag(dropped);
    await_written(status_written + 1, name);
    await_job(dropped, 4 * WatchdogUnit, name);
    expect_counts(holder_count + 2, holder_count + 2, quarantined_jobs + 1, quarantined_jobs + 1,
                  "aborted job waiting");
    read_fetched(from, upto);
    fetched_before = status_fetched;
    new_job(next[0], MaskHard, CW_NORMAL, 1'b0);
    launch(next[0]);
    new_job(next[1], MaskHard, CW_NORMAL, 1'b0);
    launch(next[1]);
    deadline = cycle + 5000;
    while (cycle < deadline) begin
      read_fetched(from, upto);
      void'(tb_check_eq(status_fetched, fetched_before, "descriptors fetched while all are held"));
      expect_counts(holder_count + 2, holder_count + 2, quarantined_jobs + 1, quarantined_jobs + 1,
                    "aborted job waiting");
      repeat (200) @(posedge clk);
    end

    // One holder's response frees its slot. The holder's own context frees at its
    // completion, the dropped job's once the job ahead has its slot.
    ends_before = sense_ends;
    watch_moves(ahead, lane);
    u_sense.release_withheld_at(withheld[0]);
    released = 1'b0;
    held_until = 0;
    deadline = cycle + 100_000;
    while (!released && cycle < deadline) begin
      timed_read(CL_REG_STATUS, value, from, upto);
      quarantined = int'(value[14:8]);
      if (quarantined == quarantined_jobs + 1) held_until = upto;
      if (sense_ends == ends_before || upto <= sense_end_cycle) begin
        void'(tb_check_eq(quarantined, quarantined_jobs + 1,
                          "quarantined contexts before the holder's response ended"));
      end else if (ahead_moved != 0 && from >= ahead_moved + QueueHoldLag) begin
        void'(tb_check_eq(quarantined, quarantined_jobs, $sformatf(
                          "quarantined contexts %0d cycles after the job ahead moved",
                          from - ahead_moved)));
        released = 1'b1;
      end
      if (quarantined == quarantined_jobs) released = 1'b1;
    end
    if (!released) tb_fail("the dropped job's context was never freed");
    if (ahead_moved == 0) $display("%s: the held context was free before the job ahead moved", name);
    else $display("%s: the held context was freed between %0d and %0d cycles from the move of the job ahead",
                  name, longint'(held_until) - longint'(ahead_moved), longint'(upto) - longint'(ahead_moved));

    // Each of the two descriptors is fetched within the bound of one of the freed contexts
    written_before = status_written;
    holder_written = 0;
    deadline = cycle + 100_000;
    while (status_fetched < fetched_before + 2 && cycle < deadline) begin
      int due;
      read_written(from, upto);
      if (holder_written == 0 && status_written > written_before) holder_written = upto;
      read_fetched(from, upto);
      due = 0;
      if (ahead_moved != 0 && from >= ahead_moved + QueueHoldLag + FetchLag) due++;
      if (holder_written != 0 && from >= holder_written + StatusLag + FetchLag) due++;
      void'(tb_check(status_fetched - fetched_before >= due, $sformatf(
                     "%0d of 2 descriptors fetched and %0d due (job ahead moved at %0d, completion shown by %0d, read at %0d)",
                     status_fetched - fetched_before, due, ahead_moved, holder_written, from)));
    end
    if (status_fetched < fetched_before + 2) tb_fail("the two descriptors were never fetched");

    // With every context taken again, a completion with no hold frees its context
    // for the next descriptor
    read_written(from, upto);
    fetched_before = status_fetched;
    new_job(last, MaskHard, CW_NORMAL, 1'b0);
    launch(last);
    begin
      longint unsigned written_seen;
      bit fetched;
      written_before = status_written;
      written_seen = 0;
      fetched = 1'b0;
      deadline = cycle + 200_000;
      while (!fetched && cycle < deadline) begin
        read_written(from, upto);
        if (written_seen == 0 && status_written > written_before) written_seen = upto;
        read_fetched(from, upto);
        if (status_fetched > fetched_before) begin
          fetched = 1'b1;
          read_written(from, upto);
          void'(tb_check(status_written > written_before,
                         "a descriptor fetched before any completion freed a context"));
          if (written_seen != 0)
            $display("%s: the last descriptor was fetched by %0d cycles after CPL_TAIL showed a completion",
                     name, upto - written_seen);
        end else begin
          void'(tb_check(written_seen == 0 || from < written_seen + StatusLag + FetchLag, $sformatf(
                         "descriptor not fetched %0d cycles after CPL_TAIL showed a completion",
                         from - written_seen)));
        end
      end
      if (!fetched) tb_fail("the last descriptor was never fetched");
    end

    u_sense.release_withheld();
    wait_done(name);
    while (!u_sense.stream_idle() || u_sense.outstanding() != 0) repeat (64) @(posedge clk);
    repeat (2000) @(posedge clk);
    expect_counts(0, 0, 0, 0, "at the end");
    stop_reader();
    check_counters(1'b1);
  endtask

  task automatic run_status_test(string name);
    /* verilator no_inline_task */
    case (name)
      "status_counts": test_status_counts();
      "soft_hold": hold_test(1'b0);
      "xor_hold": hold_test(1'b1);
      default: run_log_test(name);
    endcase
  endtask
