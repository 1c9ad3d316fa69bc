// Scoreboard and job bookkeeping of the engine testbench, included in cl_tb_engine_pkg.
// The players in the top only call into this class. Verilator inlines the
// top's tasks into its processes, and with the checks inlined as well the
// generated code grew past what the C++ compiler could build.
class cl_tb_env;
  string            test_name;
  int unsigned      seed;
  bit               verbose;
  longint unsigned  cycle;
  cl_tb_rng         rng;
  cl_tb_stimulus    stim;
  cl_tb_ref_decoder ref_decoder;

  int unsigned passed;
  int unsigned failed;

  // Configuration mirror, written by the top together with cfg
  int unsigned iter_limit;
  int unsigned erased_threshold;

  // Jobs
  cl_tb_job        live[int unsigned];
  cl_tb_job        send_queue[$];
  cl_tb_job        all_jobs[$];
  bit              job_busy[CL_JOBS];
  cl_gen_t         next_gen[CL_JOBS];
  int unsigned     next_job_index;
  int unsigned     job_count;
  int unsigned     max_outstanding;
  longint unsigned last_progress;

  // Banks as the testbench sees them
  tb_bank_state_e bank_state[TbBanks];
  cl_tb_job       bank_job[TbBanks];
  tb_release_t    release_queue[$];
  cl_tb_job       loaded_queue[CL_ENGINES][$];

  // Output collection per engine
  cl_dec_head_t    post_head[CL_ENGINES];
  cl_tb_job        post_job[CL_ENGINES];
  int unsigned     post_column[CL_ENGINES];
  logic [CL_Z-1:0] post_hard[CL_ENGINES][CL_COLUMNS];
  logic [CL_Z-1:0] post_channel[CL_ENGINES][CL_COLUMNS];
  bit              post_open[CL_ENGINES];
  cl_model_cw_t    dut_hard;

  // Activity
  int unsigned busy_count[CL_ENGINES];
  bit          both_busy_seen;
  int unsigned decode_done_count[CL_ENGINES];
  int unsigned decodes_seen[CL_ENGINES];
  longint unsigned stall_cycles[CL_ENGINES];
  int unsigned log_entries;

  // Memory errors
  int unsigned     corrected_events[CL_MEMS][CL_ENGINES];
  int unsigned     uncorrected_events[CL_MEMS][CL_ENGINES];
  int unsigned     injections_taken;
  longint unsigned inject_cycle;
  int unsigned     mem_errors_seen;
  int unsigned     sweep_errors;
  int unsigned converged_checked;
  int unsigned aborted;
  int unsigned soft_first_seen;

  function new(string name, int unsigned seed_value, bit verbose_value);
    test_name = name;
    seed = seed_value;
    verbose = verbose_value;
    cycle = 0;
    rng = new(longint'(seed_value));
    stim = new(rng);
    ref_decoder = new();
    passed = 0;
    failed = 0;
    iter_limit = CL_ITER_MAX;
    erased_threshold = 256;
    next_job_index = 0;
    job_count = 0;
    max_outstanding = 8;
    last_progress = 0;
    both_busy_seen = 1'b0;
    log_entries = 0;
    injections_taken = 0;
    inject_cycle = 0;
    mem_errors_seen = 0;
    sweep_errors = 0;
    for (int m = 0; m < CL_MEMS; m++) begin
      for (int e = 0; e < CL_ENGINES; e++) begin
        corrected_events[m][e] = 0;
        uncorrected_events[m][e] = 0;
      end
    end
    converged_checked = 0;
    soft_first_seen = 0;
    for (int j = 0; j < CL_JOBS; j++) begin
      job_busy[j] = 1'b0;
      next_gen[j] = '0;
    end
    for (int b = 0; b < TbBanks; b++) begin
      bank_state[b] = BANK_FREE;
      bank_job[b] = null;
    end
    for (int e = 0; e < CL_ENGINES; e++) begin
      post_open[e] = 1'b0;
      post_job[e] = null;
      post_column[e] = 0;
      busy_count[e] = 0;
      decode_done_count[e] = 0;
      decodes_seen[e] = 0;
      stall_cycles[e] = 0;
    end
  endfunction

  // The RTL code package and the C header of the model come from one
  // generator run; a codeword of the C encoder must pass every check row of
  // the package
  function bit code_tables_agree();
    int unsigned weight = 0;
    bit parity[CL_Z];
    stim.random_payload();
    stim.encode();
    for (int unsigned k = 0; k < CL_LAYERS; k++) begin
      for (int unsigned r = 0; r < CL_Z; r++) parity[r] = 1'b0;
      for (int unsigned e = CL_LAYER_START[k]; e < CL_LAYER_START[k] + CL_LAYER_EDGES[k]; e++) begin
        for (int unsigned r = 0; r < CL_Z; r++) begin
          int unsigned b = int'(CL_EDGE_COLUMN[e]) * CL_Z + ((r + int'(CL_EDGE_SHIFT[e])) & (CL_Z - 1));
          parity[r] ^= stim.codeword[b>>3][b&7];
        end
      end
      for (int unsigned r = 0; r < CL_Z; r++) weight += parity[r];
    end
    return weight == 0;
  endfunction

  // Reporting

  // With +fail_fast the run ends at its first failed check
  function void fail(string message);
    failed++;
    $display("FAIL test=%s seed=%0d cycle=%0d: %s", test_name, seed, cycle, message);
    if ($test$plusargs("fail_fast")) $fatal(1, "stopped at the first failure (+fail_fast)");
  endfunction

  function void note(string message);
    $display("[%0d] %s", cycle, message);
  endfunction

  function void require(bit condition, string what);
    if (condition) note($sformatf("covered: %s", what));
    else fail($sformatf("stimulus did not reach: %s", what));
  endfunction

  function void progress();
    last_progress = cycle;
  endfunction

  function string expected_text(cl_tb_job job);
    case (job.expect_kind)
      TB_EXPECT_ERASED: return $sformatf("ERASED event, zero count %0d, no decode", job.zero_count);
      TB_EXPECT_LOAD_ERROR: return "LOAD_ERROR event, no decode";
      TB_EXPECT_MEM_ERROR:
      return $sformatf("head with mem_error, memory %s, iterations %0d, then one last beat",
                       job.expect_mem.name(), job.expect_iterations);
      default:
      return $sformatf("decode, iterations %0d, converged %0d, all %0d bits as the model",
                       job.iterations, job.converged, TbN);
    endcase
  endfunction

  // One report per job: stimulus, expected, seen
  function void conclude(cl_tb_job job, string problems, string seen);
    job.done = 1'b1;
    job.finish_cycle = cycle;
    if (problems == "") begin
      passed++;
      if (verbose) note($sformatf("job #%0d %s ok: %s", job.number, job.owner_text(), seen));
    end else begin
      failed++;
      $display("FAIL test=%s seed=%0d job #%0d (%s)\n  stimulus: %s\n  expected: %s\n  seen:     %s\n  problems:%s",
               test_name, seed, job.number, job.owner_text(), job.label, expected_text(job), seen,
               problems);
      if ($test$plusargs("fail_fast")) $fatal(1, "stopped at the first failure (+fail_fast)");
    end
    job_busy[job.req.ctx.owner.job] = 1'b0;
    live.delete(job.key);
  endfunction

  // Jobs

  function cl_tb_job new_job(string label);
    cl_tb_job job = new(job_count, label);
    job_count++;
    job.iter_limit = iter_limit;
    return job;
  endfunction

  function void expect_model(cl_tb_job job);
    int unsigned iterations;
    bit converged;
    cl_dpi_decode(job.llr, job.iter_limit, job.hard, iterations, converged);
    job.iterations = iterations;
    job.converged = converged;
  endfunction

  function cl_dec_req_t random_request(cl_llr_mode_e mode, int unsigned seed_value,
                                       int unsigned codeword_index);
    cl_dec_req_t req = '0;
    case (mode)
      CL_MODE_SOFT2: req.ctx.step = CL_STEP_SOFT2;
      CL_MODE_SOFT3: req.ctx.step = CL_STEP_SOFT3;
      default: req.ctx.step = rng.chance(500_000) ? CL_STEP_HARD : CL_STEP_RETRY;
    endcase
    req.ctx.out_addr = {rng.word() >> 5, 5'd0};
    req.ctx.deliver = rng.chance(800_000);
    req.src = (req.ctx.step == CL_STEP_HARD) ? CL_SRC_BUFFER : CL_SRC_SLOT;
    req.src_addr = {rng.word() >> 5, 5'd0};
    req.soft_slot = 2'(rng.below(4));
    req.mode = mode;
    req.die = cl_die_t'(rng.below(CL_DIES));
    req.page_type = cl_page_type_e'(rng.below(3));
    req.seed = seed_value;
    req.codeword = 2'(codeword_index);
    req.erased_check = (req.ctx.step == CL_STEP_HARD) && rng.chance(500_000);
    return req;
  endfunction

  function cl_llr_mode_e random_mode();
    int unsigned pick = rng.below(100);
    if (pick < 70) return CL_MODE_HARD;
    if (pick < 85) return CL_MODE_SOFT2;
    return CL_MODE_SOFT3;
  endfunction

  function int unsigned random_seed();
    return cl_dpi_page_seed(rng.below(CL_DIES), rng.below(65536), rng.below(4096), rng.below(3));
  endfunction

  // Random codeword through the channel and the LLR map
  function cl_tb_job channel_job(int unsigned ber_ppm, cl_llr_mode_e mode, bit allow_table);
    cl_tb_job job;
    int unsigned seed_value = random_seed();
    int unsigned codeword_index = rng.below(4);
    bit custom_table = allow_table && rng.chance(150_000);
    string mode_text = (mode == CL_MODE_HARD) ? "hard" : (mode == CL_MODE_SOFT2) ? "2-bit" : "3-bit";

    stim.random_payload();
    stim.encode();
    stim.scramble(seed_value, codeword_index);
    stim.channel(ber_ppm);
    stim.soft_planes(mode, ber_ppm);
    if (custom_table) stim.random_table();
    else stim.default_table(mode);
    stim.map_llr(mode);

    job = new_job($sformatf(
        "%s mode, raw BER %0.2f%%, %0d channel errors, seed %08x codeword %0d%s, iteration limit %0d",
        mode_text, real'(ber_ppm) / 10_000.0, stim.channel_errors, seed_value, codeword_index,
        custom_table ? $sformatf(", LLR table %s", stim.table_text()) : "", iter_limit));
    job.llr = stim.llr;
    job.zero_count = stim.zero_count();
    job.req = random_request(mode, seed_value, codeword_index);
    expect_model(job);
    return job;
  endfunction

  // Job with the LLRs in stim.llr as they are
  function cl_tb_job llr_job(string label);
    cl_tb_job job = new_job($sformatf("%s, iteration limit %0d", label, iter_limit));
    job.llr = stim.llr;
    job.zero_count = 1000 + rng.below(TbN - 2000);
    job.req = random_request(CL_MODE_HARD, random_seed(), rng.below(4));
    job.req.erased_check = 1'b0;
    expect_model(job);
    return job;
  endfunction

  // Erased page read: all ones with a few zeros. Kinds 0 and 1 expect the
  // event, kind 2 sits at the threshold and kind 3 has the check off, so
  // both of those decode.
  function cl_tb_job erased_job(int unsigned zeros, int unsigned kind);
    cl_tb_job job;
    int unsigned count = (kind == 2) ? erased_threshold : zeros;
    int unsigned seed_value = random_seed();
    int unsigned index = rng.below(4);
    foreach (stim.h[i]) stim.h[i] = 8'hFF;
    for (int unsigned z = 0; z < count; z++) begin
      int unsigned b = rng.below(TbN);
      while (stim.h[b>>3][b&7] == 1'b0) b = rng.below(TbN);
      stim.h[b>>3][b&7] = 1'b0;
    end
    cl_dpi_keystream(seed_value, index, stim.keystream);
    stim.w1 = stim.h;
    stim.w2 = stim.h;
    stim.default_table(CL_MODE_HARD);
    stim.map_llr(CL_MODE_HARD);
    job = llr_job($sformatf("erased page read (all ones) with %0d zero bits, threshold %0d, erased check %0d",
                            count, erased_threshold, kind != 3));
    job.req = random_request(CL_MODE_HARD, seed_value, index);
    job.req.ctx.step = CL_STEP_HARD;
    job.req.src = CL_SRC_BUFFER;
    job.req.erased_check = (kind != 3);
    job.zero_count = cl_dpi_zero_count(stim.h);
    if (job.zero_count != count) fail("erased stimulus has the wrong zero count");
    if (kind < 2) job.expect_kind = TB_EXPECT_ERASED;
    return job;
  endfunction

  // Flips stim.llr along the chain of weight-2 parity columns through one
  // row. Every check on the chain then sees two wrong bits except the two
  // end rows, a trapping set that min-sum does not leave while the rest of
  // the codeword grows to saturation. Returns the number of bits flipped.
  function int unsigned flip_parity_chain(int unsigned row);
    int unsigned degree[CL_COLUMNS];
    int unsigned layer_a[CL_COLUMNS];
    int unsigned layer_b[CL_COLUMNS];
    int unsigned shift_a[CL_COLUMNS];
    int unsigned shift_b[CL_COLUMNS];
    int unsigned touches[CL_LAYERS];
    bit visited[CL_COLUMNS];
    int column = -1;
    int unsigned layer = 0;
    int unsigned flipped = 0;

    for (int unsigned c = 0; c < CL_COLUMNS; c++) begin
      degree[c] = 0;
      visited[c] = 1'b0;
    end
    for (int unsigned k = 0; k < CL_LAYERS; k++) begin
      touches[k] = 0;
      for (int unsigned e = CL_LAYER_START[k]; e < CL_LAYER_START[k] + CL_LAYER_EDGES[k]; e++) begin
        int unsigned c = int'(CL_EDGE_COLUMN[e]);
        if (degree[c] == 0) begin
          layer_a[c] = k;
          shift_a[c] = int'(CL_EDGE_SHIFT[e]);
        end else begin
          layer_b[c] = k;
          shift_b[c] = int'(CL_EDGE_SHIFT[e]);
        end
        degree[c]++;
      end
    end
    for (int unsigned c = 0; c < CL_COLUMNS; c++) begin
      if (degree[c] == 2) begin
        touches[layer_a[c]]++;
        touches[layer_b[c]]++;
      end
    end

    // Start at a chain end: a layer that only one weight-2 column touches
    for (int unsigned c = 0; c < CL_COLUMNS && column < 0; c++) begin
      if (degree[c] == 2 && touches[layer_a[c]] == 1) begin
        column = int'(c);
        layer = layer_a[c];
      end else if (degree[c] == 2 && touches[layer_b[c]] == 1) begin
        column = int'(c);
        layer = layer_b[c];
      end
    end

    while (column >= 0) begin
      int unsigned c = int'(column);
      int unsigned entry_shift = (layer == layer_a[c]) ? shift_a[c] : shift_b[c];
      int unsigned exit_layer = (layer == layer_a[c]) ? layer_b[c] : layer_a[c];
      int unsigned exit_shift = (layer == layer_a[c]) ? shift_b[c] : shift_a[c];
      int unsigned b = (row + entry_shift) & (CL_Z - 1);
      stim.llr[c * CL_Z + b] = -stim.llr[c * CL_Z + b];
      flipped++;
      visited[c] = 1'b1;
      row = (b + CL_Z - exit_shift) & (CL_Z - 1);
      layer = exit_layer;
      column = -1;
      for (int unsigned n = 0; n < CL_COLUMNS && column < 0; n++) begin
        if (degree[n] == 2 && !visited[n] && (layer_a[n] == layer || layer_b[n] == layer)) begin
          column = int'(n);
        end
      end
    end
    return flipped;
  endfunction

  // The testbench decoder must agree with the C model
  function void cross_check(cl_tb_job job);
    ref_decoder.decode(job.llr, job.iter_limit);
    if (ref_decoder.iterations != job.iterations || ref_decoder.converged != job.converged ||
        tb_codeword_distance(ref_decoder.hard, job.hard) != 0) begin
      fail($sformatf("testbench decoder and C model disagree on job #%0d (%s): %0d/%0d iterations, converged %0d/%0d",
                     job.number, job.label, ref_decoder.iterations, job.iterations,
                     ref_decoder.converged, job.converged));
    end
  endfunction

  // Takes a free job context under the outstanding cap; returns 0 when none
  function bit try_submit(cl_tb_job job);
    int unsigned index = 0;
    bit found = 1'b0;
    if (live.size() >= max_outstanding) return 1'b0;
    for (int unsigned n = 0; n < CL_JOBS && !found; n++) begin
      index = (next_job_index + n) % CL_JOBS;
      if (!job_busy[index]) found = 1'b1;
    end
    if (!found) return 1'b0;
    next_job_index = (index + 1) % CL_JOBS;
    job_busy[index] = 1'b1;
    job.req.ctx.owner.job = cl_job_t'(index);
    job.req.ctx.owner.gen = next_gen[index];
    next_gen[index] = next_gen[index] + 1'b1;
    job.key = {index[CL_JOB_BITS-1:0], job.req.ctx.owner.gen};
    live[job.key] = job;
    send_queue.push_back(job);
    all_jobs.push_back(job);
    return 1'b1;
  endfunction

  function bit idle();
    return live.size() == 0 && send_queue.size() == 0 && release_queue.size() == 0;
  endfunction

  // Request player

  function void take_request();
    cl_tb_job job = send_queue.pop_front();
    job.issued = 1'b1;
    job.issue_cycle = cycle;
    progress();
  endfunction

  // Events

  function void take_event(cl_dmem_evt_t evt);
    int unsigned key = {evt.owner.job, evt.owner.gen};
    cl_tb_job job;
    string problems = "";
    progress();
    if (!live.exists(key)) begin
      fail($sformatf("event %s for job %0d gen %0d, which has no open request (finished or never sent)",
                     evt.kind.name(), evt.owner.job, evt.owner.gen));
      return;
    end
    job = live[key];
    job.event_seen = 1'b1;
    if (!job.loaded) problems = {problems, " event before the load was done;"};
    if (job.output_seen) problems = {problems, " event after decode output started;"};
    case (job.expect_kind)
      TB_EXPECT_ERASED: begin
        if (evt.kind != CL_DMEM_EVT_ERASED) problems = {problems, " wrong event kind;"};
        if (int'(evt.zero_count) != job.zero_count) problems = {problems, " wrong zero count;"};
      end
      TB_EXPECT_LOAD_ERROR: begin
        if (evt.kind != CL_DMEM_EVT_LOAD_ERROR) problems = {problems, " wrong event kind;"};
      end
      default: problems = {problems, " event for a request that must be decoded;"};
    endcase
    conclude(job, problems, $sformatf("event %s, zero count %0d", evt.kind.name(), evt.zero_count));
  endfunction

  // Loader

  // offer_cycle is the cycle the command was first offered. A soft request
  // that had waited in cl_dmem for some cycles by then must be loaded first.
  function cl_tb_job take_load(cl_load_cmd_t cmd, longint unsigned offer_cycle);
    int unsigned key = {cmd.owner.job, cmd.owner.gen};
    cl_tb_job job;
    progress();
    foreach (live[waiting]) begin
      cl_tb_job other = live[waiting];
      if (other.issued && !other.loading && other.issue_cycle + SoftPriorityMargin < offer_cycle) begin
        if (cmd.mode == CL_MODE_HARD && other.req.mode != CL_MODE_HARD) begin
          fail($sformatf("hard load for job %0d gen %0d offered at cycle %0d while soft %s waited since cycle %0d",
                         cmd.owner.job, cmd.owner.gen, offer_cycle, other.owner_text(),
                         other.issue_cycle));
          break;
        end
        if (cmd.mode != CL_MODE_HARD && other.req.mode == CL_MODE_HARD) soft_first_seen++;
      end
    end
    if (!live.exists(key)) begin
      fail($sformatf("load command for job %0d gen %0d, which has no open request", cmd.owner.job,
                     cmd.owner.gen));
      return null;
    end
    job = live[key];
    if (!job.issued || job.loading) begin
      fail($sformatf("load command for %s: request sent %0d, already loading %0d", job.owner_text(),
                     job.issued, job.loading));
    end
    if (cmd.src != job.req.src || cmd.src_addr != job.req.src_addr ||
        cmd.soft_slot != job.req.soft_slot || cmd.mode != job.req.mode ||
        cmd.die != job.req.die || cmd.page_type != job.req.page_type ||
        cmd.seed != job.req.seed || cmd.codeword != job.req.codeword) begin
      fail($sformatf("load command for %s does not carry the request fields: seen %p, request %p",
                     job.owner_text(), cmd, job.req));
    end
    if (bank_state[cmd.bank] != BANK_FREE) begin
      fail($sformatf("load command for %s into bank %0d, which is %s (owner %s)", job.owner_text(),
                     cmd.bank, bank_state[cmd.bank].name(),
                     (bank_job[cmd.bank] == null) ? "none" : bank_job[cmd.bank].owner_text()));
    end
    job.loading = 1'b1;
    job.bank = cmd.bank;
    bank_state[cmd.bank] = BANK_LOADING;
    bank_job[cmd.bank] = job;
    return job;
  endfunction

  function void finish_load(cl_tb_job job);
    progress();
    job.loaded = 1'b1;
    if (job.expect_kind == TB_EXPECT_DECODE || job.expect_kind == TB_EXPECT_MEM_ERROR) begin
      bank_state[job.bank] = BANK_LOADED;
      loaded_queue[job.bank[CL_BANK_BITS-1]].push_back(job);
    end else begin
      // cl_dmem frees the bank itself on an event
      bank_state[job.bank] = BANK_FREE;
      bank_job[job.bank] = null;
    end
  endfunction

  // Engine start

  function void take_start(int unsigned engine, cl_eng_start_t start);
    cl_bank_t bank = cl_bank_t'({engine[0], start.bank});
    int unsigned key = {start.ctx.owner.job, start.ctx.owner.gen};
    cl_tb_job job;
    progress();
    if (!live.exists(key)) begin
      fail($sformatf("engine %0d started bank %0d for job %0d gen %0d, which has no open request",
                     engine, bank, start.ctx.owner.job, start.ctx.owner.gen));
      return;
    end
    job = live[key];
    if (bank_state[bank] != BANK_LOADED || bank_job[bank] != job) begin
      fail($sformatf("engine %0d started bank %0d for %s, but the bank is %s for %s", engine, bank,
                     job.owner_text(), bank_state[bank].name(),
                     (bank_job[bank] == null) ? "nobody" : bank_job[bank].owner_text()));
    end
    if (start.ctx != job.req.ctx || int'(start.zero_count) != job.zero_count) begin
      fail($sformatf("engine %0d start for %s carries ctx %p zero count %0d, request ctx %p zero count %0d",
                     engine, job.owner_text(), start.ctx, start.zero_count, job.req.ctx,
                     job.zero_count));
    end
    // Banks reach their engine in load completion order
    if (loaded_queue[engine].size() == 0 || loaded_queue[engine][0] != job) begin
      fail($sformatf("engine %0d started %s out of load completion order (next loaded: %s)", engine,
                     job.owner_text(), (loaded_queue[engine].size() == 0) ? "none" :
                     loaded_queue[engine][0].owner_text()));
    end
    foreach (loaded_queue[engine][i]) begin
      if (loaded_queue[engine][i] == job) begin
        loaded_queue[engine].delete(i);
        break;
      end
    end
    job.started = 1'b1;
    job.engine = engine;
    job.start_cycle = cycle;
    bank_state[bank] = BANK_DECODING;
    busy_count[engine]++;
    if (busy_count[0] != 0 && busy_count[1] != 0) both_busy_seen = 1'b1;
  endfunction

  // Output

  function void first_valid(cl_dec_head_t head);
    int unsigned key = {head.ctx.owner.job, head.ctx.owner.gen};
    if (live.exists(key)) live[key].output_cycle = cycle;
  endfunction

  function void check_decode(int unsigned engine);
    cl_tb_job job = post_job[engine];
    cl_dec_head_t head = post_head[engine];
    string problems = "";
    string seen;
    int unsigned hard_errors = 0;
    int unsigned channel_errors = 0;
    int first_hard = -1;
    int first_channel = -1;
    int syndrome;

    for (int unsigned i = 0; i < TbCwBytes; i++) dut_hard[i] = 8'd0;
    for (int unsigned c = 0; c < CL_COLUMNS; c++) begin
      for (int unsigned r = 0; r < CL_Z; r++) begin
        int unsigned b = c * CL_Z + r;
        dut_hard[b>>3][b&7] = post_hard[engine][c][r];
        if (post_hard[engine][c][r] !== job.expected_bit(b)) begin
          if (first_hard < 0) first_hard = int'(b);
          hard_errors++;
        end
        if (post_channel[engine][c][r] !== job.channel_bit(b)) begin
          if (first_channel < 0) first_channel = int'(b);
          channel_errors++;
        end
      end
    end
    syndrome = cl_dpi_syndrome_weight(dut_hard);

    seen = $sformatf("iterations %0d, converged %0d, %0d decoded bits differ%s, %0d channel bits differ%s, syndrome weight %0d, engine %0d bank %0d",
                     head.iterations, head.converged, hard_errors,
                     (first_hard >= 0) ? $sformatf(" (first bit %0d)", first_hard) : "",
                     channel_errors,
                     (first_channel >= 0) ? $sformatf(" (first bit %0d)", first_channel) : "",
                     syndrome, engine, head.bank);

    if (job.expect_kind == TB_EXPECT_MEM_ERROR) begin
      problems = {problems, " decoded although a double-bit error was due;"};
    end else if (job.expect_kind != TB_EXPECT_DECODE) begin
      problems = {problems, " decoded although an event was due;"};
    end
    if (head.mem_error) problems = {problems, " mem_error set;"};
    if (hard_errors != 0) problems = {problems, " decoded bits;"};
    if (channel_errors != 0) problems = {problems, " channel bits;"};
    if (int'(head.iterations) != job.iterations) problems = {problems, " iteration count;"};
    if (head.converged != job.converged) problems = {problems, " converged flag;"};
    if (head.ctx != job.req.ctx) begin
      problems = {problems, $sformatf(" head ctx %p, request ctx %p;", head.ctx, job.req.ctx)};
    end
    if (head.bank != job.bank) begin
      problems = {problems, $sformatf(" head bank %0d, loaded bank %0d;", head.bank, job.bank)};
    end
    if (int'(head.zero_count) != job.zero_count) problems = {problems, " zero count;"};
    if (!job.started || job.engine != engine) problems = {problems, " output without a start on this engine;"};
    if (head.converged) begin
      converged_checked++;
      if (syndrome != 0) problems = {problems, " converged output with a non-zero syndrome;"};
    end
    conclude(job, problems, seen);
  endfunction

  // A codeword stopped by a double-bit error: its head and a single beat
  function void check_mem_error(int unsigned engine, cl_dec_head_t head, cl_dec_beat_t beat);
    cl_tb_job job = post_job[engine];
    string problems = "";
    if (job.expect_kind != TB_EXPECT_MEM_ERROR) problems = {problems, " unexpected mem_error;"};
    else begin
      if (head.mem != job.expect_mem) problems = {problems, " memory;"};
      if (int'(head.iterations) != job.expect_iterations) problems = {problems, " iteration count;"};
    end
    if (head.converged) problems = {problems, " converged flag;"};
    if (!beat.last || int'(beat.column) != CL_COLUMNS - 1) problems = {problems, " beat is not the last column;"};
    if (head.ctx != job.req.ctx) problems = {problems, " head ctx;"};
    if (head.bank != job.bank) problems = {problems, " head bank;"};
    if (!job.started || job.engine != engine) problems = {problems, " output without a start on this engine;"};
    mem_errors_seen++;
    conclude(job, problems, $sformatf("mem_error, memory %s, iterations %0d, engine %0d bank %0d",
                                      head.mem.name(), head.iterations, engine, head.bank));
  endfunction

  // Returns 1 on the last beat of a codeword
  function bit take_beat(int unsigned engine, cl_dec_head_t head, cl_dec_beat_t beat,
                         longint unsigned release_delay);
    progress();
    if (!post_open[engine] && head.mem_error) begin
      int unsigned key = {head.ctx.owner.job, head.ctx.owner.gen};
      tb_release_t item;
      decodes_seen[engine]++;
      if (busy_count[engine] != 0) busy_count[engine]--;
      if (live.exists(key)) begin
        post_job[engine] = live[key];
        post_job[engine].output_seen = 1'b1;
        check_mem_error(engine, head, beat);
      end else begin
        fail($sformatf("engine %0d mem_error output for job %0d gen %0d, which has no open request",
                       engine, head.ctx.owner.job, head.ctx.owner.gen));
      end
      item.bank = head.bank;
      item.due = cycle + release_delay;
      release_queue.push_back(item);
      post_job[engine] = null;
      return 1'b1;
    end
    if (!post_open[engine]) begin
      int unsigned key = {head.ctx.owner.job, head.ctx.owner.gen};
      post_open[engine] = 1'b1;
      post_head[engine] = head;
      post_column[engine] = 0;
      post_job[engine] = null;
      if (head.bank[CL_BANK_BITS-1] != engine[0]) begin
        fail($sformatf("engine %0d output carries bank %0d of the other engine", engine, head.bank));
      end
      if (live.exists(key)) begin
        post_job[engine] = live[key];
        post_job[engine].output_seen = 1'b1;
      end else begin
        fail($sformatf("engine %0d output for job %0d gen %0d, which has no open request (after its event, finished, or never sent)",
                       engine, head.ctx.owner.job, head.ctx.owner.gen));
      end
    end
    if (head != post_head[engine]) begin
      fail($sformatf("engine %0d head changed within a codeword at column %0d: %p then %p", engine,
                     post_column[engine], post_head[engine], head));
    end
    if (int'(beat.column) != post_column[engine]) begin
      fail($sformatf("engine %0d beat for column %0d where column %0d was due", engine, beat.column,
                     post_column[engine]));
    end
    if (beat.last != (post_column[engine] == CL_COLUMNS - 1)) begin
      fail($sformatf("engine %0d last flag %0d on beat %0d", engine, beat.last, post_column[engine]));
    end
    if (post_column[engine] < CL_COLUMNS) begin
      post_hard[engine][post_column[engine]] = beat.hard;
      post_channel[engine][post_column[engine]] = beat.channel;
    end
    post_column[engine]++;
    if (beat.last || post_column[engine] == CL_COLUMNS) begin
      tb_release_t item;
      post_open[engine] = 1'b0;
      decodes_seen[engine]++;
      if (busy_count[engine] != 0) busy_count[engine]--;
      if (post_column[engine] != CL_COLUMNS) begin
        fail($sformatf("engine %0d codeword ended after %0d beats", engine, post_column[engine]));
      end
      if (post_job[engine] != null) check_decode(engine);
      item.bank = post_head[engine].bank;
      item.due = cycle + release_delay;
      release_queue.push_back(item);
      post_job[engine] = null;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // Abort acknowledged as stopped: the job ends without output and cl_dmem
  // frees its bank
  function void take_abort(int unsigned engine, cl_jobref_t owner, logic bank_in_engine);
    int unsigned key = {owner.job, owner.gen};
    cl_bank_t bank = cl_bank_t'({engine[0], bank_in_engine});
    cl_tb_job job;
    string problems = "";
    progress();
    if (!live.exists(key)) begin
      fail($sformatf("engine %0d stopped job %0d gen %0d, which has no open request", engine,
                     owner.job, owner.gen));
      return;
    end
    job = live[key];
    if (!job.started || job.engine != engine) problems = {problems, " stopped without a start on this engine;"};
    if (job.output_seen) problems = {problems, " stopped after its output began;"};
    if (job.bank != bank) problems = {problems, $sformatf(" stopped bank %0d, loaded bank %0d;", bank, job.bank)};
    if (bank_state[bank] != BANK_DECODING) problems = {problems, $sformatf(" bank %0d is %s;", bank, bank_state[bank].name())};
    bank_state[bank] = BANK_FREE;
    bank_job[bank] = null;
    if (busy_count[engine] != 0) busy_count[engine]--;
    aborted++;
    conclude(job, problems, $sformatf("stopped by an abort on engine %0d", engine));
  endfunction

  // Bank release: returns 1 and the bank when one is due this cycle
  function bit next_release(output cl_bank_t bank);
    bank = '0;
    for (int i = 0; i < release_queue.size(); i++) begin
      if (release_queue[i].due <= cycle) begin
        bank = release_queue[i].bank;
        if (bank_state[bank] != BANK_DECODING) begin
          fail($sformatf("bank %0d released while %s", bank, bank_state[bank].name()));
        end
        bank_state[bank] = BANK_FREE;
        bank_job[bank] = null;
        release_queue.delete(i);
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function void report_open();
    foreach (live[key]) begin
      cl_tb_job job = live[key];
      $display("  open: job #%0d %s sent %0d loading %0d loaded %0d started %0d output %0d bank %0d",
               job.number, job.owner_text(), job.issued, job.loading, job.loaded, job.started,
               job.output_seen, job.bank);
    end
  endfunction

  function void final_checks();
    for (int unsigned e = 0; e < CL_ENGINES; e++) begin
      if (decode_done_count[e] != decodes_seen[e]) begin
        fail($sformatf("engine %0d pulsed decode_done %0d times for %0d decodes output", e,
                       decode_done_count[e], decodes_seen[e]));
      end
    end
    foreach (all_jobs[i]) begin
      if (!all_jobs[i].done) begin
        fail($sformatf("job #%0d (%s) got no outcome", all_jobs[i].number, all_jobs[i].owner_text()));
      end
    end
    $display("decodes: engine 0 %0d, engine 1 %0d; stall cycles: engine 0 %0d, engine 1 %0d; dmem log entries %0d",
             decodes_seen[0], decodes_seen[1], stall_cycles[0], stall_cycles[1], log_entries);
  endfunction
endclass
