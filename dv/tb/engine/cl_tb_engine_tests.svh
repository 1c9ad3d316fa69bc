// Tests of the engine testbench, included in cl_tb_engine

// Player settings

function automatic void knobs_random();
  req_gap_max = 20;
  load_ready_ppm = 600_000;
  load_delay_max = 40;
  column_gap_max = 3;
  evt_ready_ppm = 500_000;
  out_ready_low_ppm = 700_000;
  release_delay_max = 60;
  env.max_outstanding = 10;
endfunction

// Loader at full rate, post never stalls, requests queued ahead
function automatic void knobs_full_rate();
  req_gap_max = 0;
  load_ready_ppm = 1_000_000;
  load_delay_max = 0;
  column_gap_max = 0;
  evt_ready_ppm = 1_000_000;
  out_ready_low_ppm = 0;
  release_delay_max = 0;
  env.max_outstanding = CL_JOBS;
endfunction

// random: mixed BER and modes, both engines busy, random back-pressure. The two
// seeds of the CI list compare 320 codewords with the model.
task automatic test_random();
  int unsigned count = (count_arg != 0) ? count_arg : 160;
  int unsigned ber_ppm[4] = '{2_000, 5_000, 10_000, 20_000};
  int unsigned converged = 0;
  int unsigned unconverged = 0;
  for (int unsigned n = 0; n < count; n++) begin
    cl_tb_job job = env.channel_job(ber_ppm[env.rng.below(4)], env.random_mode(), 1'b1);
    if (job.converged) converged++;
    else unconverged++;
    submit(job);
  end
  wait_idle();
  env.note($sformatf("%0d decodes converged and %0d did not in the model", converged, unconverged));
  env.require(env.both_busy_seen, "both engines decoding at once");
  env.require(converged != 0 && unconverged != 0, "converged and unconverged decodes");
  env.require(env.soft_first_seen != 0, "a soft load taken ahead of a waiting hard request");
endtask

// limit: decodes that run into the iteration limit
task automatic test_limit();
  int unsigned limits[3] = '{1, 5, 20};
  foreach (limits[l]) begin
    int unsigned at_limit = 0;
    set_iter_limit(limits[l]);
    for (int unsigned n = 0; n < 4; n++) begin
      cl_tb_job job = env.channel_job(30_000 + env.rng.below(20_000), CL_MODE_HARD, 1'b0);
      if (job.iterations == limits[l] && !job.converged) at_limit++;
      submit(job);
    end
    // A few that may stop inside the limit
    for (int unsigned n = 0; n < 2; n++) submit(env.channel_job(3_000, env.random_mode(), 1'b0));
    wait_idle();
    env.require(at_limit != 0, $sformatf("decodes stopped unconverged at limit %0d", limits[l]));
  end
endtask

// wrong: LLRs of another valid codeword with a few errors converge to it
task automatic test_wrong();
  int unsigned count = (count_arg != 0) ? count_arg : 6;
  int unsigned made = 0;
  for (int unsigned attempt = 0; made < count && attempt < 10 * count; attempt++) begin
    cl_tb_job job = wrong_job(made[0]);
    if (job == null) continue;
    made++;
    submit(job);
  end
  wait_idle();
  env.require(made == count, $sformatf("%0d decodes converging to a wrong codeword", count));
endtask

// Transmitted codeword A; the LLRs are those of another valid codeword B
// with a few bit errors. Returns null when the model does not land on B.
function automatic cl_tb_job wrong_job(bit bad_crc);
  cl_tb_stimulus stim = env.stim;
  cl_model_cw_t sent;
  cl_model_cw_t other;
  int unsigned distance = 0;
  int unsigned errors = 1 + env.rng.below(12);
  int unsigned seed_value = env.random_seed();
  int unsigned index = env.rng.below(4);
  cl_tb_job job;

  stim.random_payload();
  stim.encode();
  sent = stim.codeword;
  stim.random_payload();
  if (bad_crc) stim.encode_bad_crc();
  else stim.encode();
  other = stim.codeword;
  distance = tb_codeword_distance(sent, other);

  stim.scramble(seed_value, index);
  stim.h = stim.raw;
  for (int unsigned e = 0; e < errors; e++) begin
    int unsigned b = env.rng.below(TbN);
    stim.h[b>>3][b&7] = ~stim.h[b>>3][b&7];
  end
  stim.w1 = stim.h;
  stim.w2 = stim.h;
  stim.default_table(CL_MODE_HARD);
  stim.map_llr(CL_MODE_HARD);
  job = env.llr_job($sformatf(
      "hard LLRs of a valid codeword%s with %0d bit errors, %0d bits away from the transmitted codeword",
      bad_crc ? " with a wrong CRC field" : "", errors, distance));
  job.req = env.random_request(CL_MODE_HARD, seed_value, index);
  job.zero_count = stim.zero_count();
  if (!job.converged || tb_codeword_distance(job.hard, other) != 0 ||
      tb_codeword_distance(job.hard, sent) == 0) begin
    return null;
  end
  return job;
endfunction

// saturate: APP and Q clamp at both ends, ties, zero LLRs
task automatic test_saturate();
  int unsigned q_high = 0;
  int unsigned q_low = 0;
  int unsigned app_high = 0;
  int unsigned app_low = 0;
  int unsigned ties = 0;
  for (int unsigned variant = 0; variant < 12; variant++) begin
    cl_tb_job job = saturate_job(variant);
    env.cross_check(job);
    q_high += env.ref_decoder.q_sat_high;
    q_low += env.ref_decoder.q_sat_low;
    app_high += env.ref_decoder.app_sat_high;
    app_low += env.ref_decoder.app_sat_low;
    ties += env.ref_decoder.min_ties;
    env.note($sformatf("%s: %0d iterations, converged %0d, Q clamps %0d high %0d low, APP clamps %0d high %0d low",
                       job.label, job.iterations, job.converged, env.ref_decoder.q_sat_high,
                       env.ref_decoder.q_sat_low, env.ref_decoder.app_sat_high,
                       env.ref_decoder.app_sat_low));
    submit(job);
  end
  wait_idle();
  env.require(q_high != 0 && q_low != 0, "Q clamped at +63 and at -63");
  env.require(app_high != 0 && app_low != 0, "APP clamped at +63 and at -63");
  env.require(ties != 0, "equal magnitudes in the min finder");
endtask

function automatic cl_tb_job saturate_job(int unsigned variant);
  cl_tb_stimulus stim = env.stim;
  string label;
  stim.random_payload();
  stim.encode();
  case (variant)
    0: begin
      stim.strong_llr(7);
      label = "codeword at +7/-7";
    end
    1, 2, 3: begin
      int unsigned flips = (variant == 1) ? 3 : (variant == 2) ? 12 : 60;
      stim.strong_llr(7);
      for (int unsigned f = 0; f < flips; f++) begin
        int unsigned b = env.rng.below(TbN);
        stim.llr[b] = -stim.llr[b];
      end
      label = $sformatf("codeword at +7/-7 with %0d bits at the wrong strong sign", flips);
    end
    4: begin
      foreach (stim.llr[i]) stim.llr[i] = env.rng.chance(500_000) ? 8'sd7 : -8'sd7;
      label = "random +7/-7, no codeword";
    end
    5: begin
      foreach (stim.llr[i]) stim.llr[i] = -8'sd7;
      label = "all -7 (odd row degrees, so not a codeword)";
    end
    6: begin
      stim.strong_llr(7);
      foreach (stim.llr[i]) if (env.rng.chance(200_000)) stim.llr[i] = -stim.llr[i];
      label = "codeword at +7/-7 with 20% at the wrong strong sign";
    end
    7: begin
      foreach (stim.llr[i]) stim.llr[i] = 8'sd0;
      label = "all zero";
    end
    8: begin
      foreach (stim.llr[i]) stim.llr[i] = byte'(int'(env.rng.below(3)) - 1);
      label = "random -1/0/+1";
    end
    10, 11: begin
      int unsigned row = env.rng.below(CL_Z);
      int unsigned flipped;
      stim.strong_llr((variant == 10) ? 7 : 4);
      flipped = env.flip_parity_chain(row);
      label = $sformatf("codeword at +%0d/-%0d with the %0d-bit chain of weight-2 parity columns through row %0d flipped",
                        (variant == 10) ? 7 : 4, (variant == 10) ? 7 : 4, flipped, row);
    end
    default: begin
      stim.strong_llr(1);
      foreach (stim.llr[i]) begin
        int magnitude = int'(env.rng.below(8));
        stim.llr[i] = (stim.llr[i] < 0) ? byte'(-magnitude) : byte'(magnitude);
        if (env.rng.chance(30_000)) stim.llr[i] = -stim.llr[i];
      end
      label = "codeword with random magnitudes 0 to 7 and 3% wrong signs";
    end
  endcase
  return env.llr_job(label);
endfunction

// early_stop: converged stops, a sign difference between Q and the old APP
// in the stopping iteration, a zero syndrome that must not stop the decode,
// and a stop at exactly the limit
task automatic test_early_stop();
  int unsigned early = 0;
  int unsigned attempts = 0;
  int unsigned run_on = 0;
  cl_tb_job sign_case = null;

  for (int unsigned n = 0; n < 10; n++) begin
    cl_tb_job job = env.channel_job(2_000 + env.rng.below(2_500), env.random_mode(), 1'b1);
    if (job.converged && job.iterations < job.iter_limit) early++;
    submit(job);
  end

  // Search near the waterfall for the directed case
  while ((sign_case == null || run_on == 0) && attempts < 40) begin
    bit soft_mode = attempts[0];
    cl_tb_job job = env.channel_job(soft_mode ? 3_000 + env.rng.below(8_000) : 2_000 + env.rng.below(3_000),
                                    soft_mode ? CL_MODE_SOFT3 : CL_MODE_HARD, 1'b0);
    attempts++;
    if (!job.converged || job.iterations < 2) continue;
    env.cross_check(job);
    if (env.ref_decoder.zero_syndrome_run_on != 0) begin
      run_on++;
      job.label = $sformatf("%s; zero syndrome after %0d iterations without a quiet one",
                            job.label, env.ref_decoder.zero_syndrome_run_on);
    end
    if (sign_case == null && env.ref_decoder.quiet_sign_differences != 0) begin
      job.label = $sformatf("%s; %0d edge rows where sign(Q) differs from the old APP in the stopping iteration",
                            job.label, env.ref_decoder.quiet_sign_differences);
      sign_case = job;
    end
    submit(job);
  end
  env.note($sformatf("directed search took %0d candidates", attempts));
  env.require(early >= 5, "at least five decodes stopped before the limit");
  env.require(sign_case != null, "sign(Q) != sign(old APP) in the stopping iteration");
  env.require(run_on != 0, "a zero syndrome at the end of an iteration that was not quiet");

  // Stop at exactly the limit, and one iteration short of it
  if (sign_case != null) begin
    cl_model_llr_t saved = sign_case.llr;
    int unsigned stop_iteration = sign_case.iterations;
    for (int unsigned limit = stop_iteration - 1; limit <= stop_iteration; limit++) begin
      cl_tb_job job;
      set_iter_limit(limit);
      env.stim.llr = saved;
      job = env.llr_job($sformatf("directed case (job #%0d) that converges at iteration %0d",
                                  sign_case.number, stop_iteration));
      if (limit == stop_iteration && !(job.converged && job.iterations == limit)) begin
        env.fail("model does not converge at the limit on the directed case");
      end
      submit(job);
    end
    set_iter_limit(CL_ITER_MAX);
  end
  wait_idle();
  env.require(env.converged_checked >= 5, "syndrome of converged outputs checked");
endtask

// stop_rule: an iteration in which every row passes while a written APP value
// still changes its hard decision must not end the decode. Strong codewords
// with 14 to 25 bits at the wrong strong sign reach it in about 3% of draws.
// Each hit runs twice: at the full limit, where the decode goes on, and with
// the limit at that iteration, where it stops unconverged.
task automatic test_stop_rule();
  int unsigned wanted = (count_arg != 0) ? count_arg : 3;
  int unsigned found = 0;
  int unsigned attempts = 0;
  while (found < wanted && attempts < 2000) begin
    cl_tb_job job;
    cl_model_llr_t saved;
    int unsigned flips = 14 + env.rng.below(12);
    int unsigned late;
    attempts++;
    env.stim.random_payload();
    env.stim.encode();
    env.stim.strong_llr(7);
    for (int unsigned f = 0; f < flips; f++) begin
      int unsigned b = env.rng.below(65 * CL_Z);
      env.stim.llr[b] = -env.stim.llr[b];
    end
    job = env.llr_job($sformatf("codeword at +7/-7 with %0d bits at the wrong strong sign", flips));
    if (!job.converged || job.iterations < 3) continue;
    late = late_change_iteration(job.llr, job.iter_limit, job.iterations);
    if (late == 0) continue;
    found++;
    job.label = $sformatf("%s; every row passes in iteration %0d but a hard decision changes",
                          job.label, late);
    saved = job.llr;
    submit(job);

    set_iter_limit(late);
    env.stim.llr = saved;
    job = env.llr_job($sformatf("same LLRs as job #%0d, limit at the iteration whose rows all pass",
                                job.number));
    if (job.converged || job.iterations != late) begin
      env.fail($sformatf("model does not stop unconverged at limit %0d on job #%0d", late,
                         job.number));
    end
    submit(job);
    set_iter_limit(CL_ITER_MAX);
  end
  wait_idle();
  env.note($sformatf("%0d stop-rule cases in %0d draws", found, attempts));
  env.require(found == wanted, $sformatf("%0d iterations with all rows passing and a changed hard decision",
                                         wanted));
endtask

// First iteration (counted from 1), before the last one of the C model's
// decode, in which every row of every layer passes on the values read and a
// written value still changes its hard decision; 0 when there is none
function automatic int unsigned late_change_iteration(cl_model_llr_t llr, int unsigned limit,
                                                      int unsigned iterations);
  cl_model_llr_t read_values;
  cl_model_llr_t written_values;
  for (int unsigned iteration = 1; iteration + 1 < iterations; iteration++) begin
    bit rows_pass = 1'b1;
    bit changed = 1'b0;
    if (cl_dpi_decode_snapshot(llr, limit, iteration - 1, CL_LAYERS - 1, read_values) != 0) begin
      env.fail("C model snapshot missing");
      return 0;
    end
    for (int unsigned k = 0; k < CL_LAYERS; k++) begin
      bit parity[CL_Z];
      int unsigned first = CL_LAYER_START[k];
      int unsigned last = CL_LAYER_START[k] + CL_LAYER_EDGES[k];
      if (cl_dpi_decode_snapshot(llr, limit, iteration, k, written_values) != 0) begin
        env.fail("C model snapshot missing");
        return 0;
      end
      foreach (parity[r]) parity[r] = 1'b0;
      for (int unsigned e = first; e < last; e++) begin
        int unsigned base = int'(CL_EDGE_COLUMN[e]) * CL_Z;
        for (int unsigned r = 0; r < CL_Z; r++) begin
          int unsigned b = base + ((r + int'(CL_EDGE_SHIFT[e])) & (CL_Z - 1));
          parity[r] ^= (read_values[b] < 0);
          if ((read_values[base+r] < 0) != (written_values[base+r] < 0)) changed = 1'b1;
        end
      end
      foreach (parity[r]) if (parity[r]) rows_pass = 1'b0;
      read_values = written_values;
    end
    if (rows_pass && changed) return iteration + 1;
  end
  return 0;
endfunction

// abort: aborts before the start, in an iteration, in the last iteration,
// during the output pass and for a job that is not in the engine. A long
// decode keeps the other engine busy, so the new decode that follows each
// abort at once lands on the aborted engine. Every decode that is not
// stopped is compared with the model as usual.
task automatic test_abort();
  int unsigned rounds = (count_arg != 0) ? count_arg : 25;
  int unsigned stopped_count[5] = '{0, 0, 0, 0, 0};
  int unsigned rounds_run[5] = '{0, 0, 0, 0, 0};
  int unsigned same_engine = 0;
  int unsigned worst_latency = 0;
  string names[5] = '{"before the start", "in an iteration", "in the last iteration",
                      "during the output pass", "for a job not in the engine"};
  env.max_outstanding = 3;
  for (int unsigned n = 0; n < rounds; n++) begin
    int unsigned kind = n % 5;
    cl_tb_job job = env.channel_job(40_000, CL_MODE_HARD, 1'b0);
    cl_tb_job next;
    cl_tb_job filler = env.channel_job(40_000, CL_MODE_HARD, 1'b0);
    cl_jobref_t owner;
    int unsigned engine;
    int unsigned latency;
    bit stopped;
    bit expect_stop;
    longint unsigned due;

    if (job.converged || job.iterations != CL_ITER_MAX) begin
      env.fail("abort stimulus stopped before the limit");
    end
    submit(job);
    owner = job.req.ctx.owner;
    case (kind)
      0: begin
        // Load under way, so the engine cannot have the bank yet
        while (!job.loading) @(posedge clk);
        engine = int'(job.bank[CL_BANK_BITS-1]);
        submit(filler);
        expect_stop = 1'b0;
      end
      1, 2: begin
        while (!job.started) @(posedge clk);
        engine = job.engine;
        submit(filler);
        if (kind == 1) due = job.start_cycle + 200 + env.rng.below(CL_ITER_MAX * 250);
        else due = job.start_cycle + 150 + (CL_ITER_MAX - 1) * 280 + env.rng.below(100);
        while (env.cycle < due) @(posedge clk);
        expect_stop = 1'b1;
      end
      3: begin
        while (!job.started) @(posedge clk);
        submit(filler);
        while (!job.output_seen) @(posedge clk);
        engine = job.engine;
        expect_stop = 1'b0;
      end
      default: begin
        // A generation of this job index that is not in use
        owner.gen = owner.gen + 1'b1;
        while (!job.started) @(posedge clk);
        engine = job.engine;
        submit(filler);
        expect_stop = 1'b0;
      end
    endcase

    abort_engine(engine, owner, stopped, latency);
    next = env.channel_job(2_000 + env.rng.below(8_000), env.random_mode(), 1'b0);
    submit(next);
    rounds_run[kind]++;
    if (stopped) stopped_count[kind]++;
    if (stopped && latency > worst_latency) worst_latency = latency;
    if (kind == 2 && (job.output_seen || !job.started)) expect_stop = stopped;
    if (stopped != expect_stop) begin
      env.fail($sformatf("abort %s of job #%0d on engine %0d: stopped %0d, expected %0d",
                         names[kind], job.number, engine, stopped, expect_stop));
    end
    if (stopped && latency > 12) begin
      env.fail($sformatf("abort of job #%0d took %0d cycles", job.number, latency));
    end
    while (!next.started && !next.done) @(posedge clk);
    if (next.started && next.engine == engine) same_engine++;
    wait_idle();
  end
  foreach (names[k]) begin
    env.note($sformatf("abort %s: %0d rounds, %0d stopped", names[k], rounds_run[k],
                       stopped_count[k]));
  end
  env.note($sformatf("worst abort latency %0d cycles, %0d of %0d new decodes on the aborted engine",
                     worst_latency, same_engine, rounds));
  env.require(stopped_count[1] == rounds_run[1] && rounds_run[1] != 0,
              "every abort in an iteration stopped the decode");
  env.require(stopped_count[2] != 0, "an abort in the last iteration stopped the decode");
  env.require(stopped_count[0] == 0 && stopped_count[3] == 0 && stopped_count[4] == 0,
              "aborts before the start, during the output pass and for another job stop nothing");
  env.require(same_engine * 2 > rounds, "most new decodes on the aborted engine");
endtask

// erased: zero count below the threshold with the check set
task automatic test_erased();
  int unsigned zero_counts[6] = '{0, 1, 17, 150, 298, 299};
  int unsigned events = 0;
  set_iter_limit(6);
  set_erased_threshold(300);
  for (int unsigned n = 0; n < 14; n++) begin
    cl_tb_job job;
    int unsigned kind = n % 7;
    if (kind < 4) job = env.erased_job(zero_counts[env.rng.below(6)], kind);
    else job = env.channel_job(2_000, CL_MODE_HARD, 1'b0);
    if (job.expect_kind == TB_EXPECT_ERASED) events++;
    submit(job);
  end
  // More requests than banks afterwards, so every bank must have been freed
  for (int unsigned n = 0; n < 8; n++) submit(env.channel_job(2_000, env.random_mode(), 1'b0));
  wait_idle();
  env.require(events != 0, "ERASED events");
endtask

// load_error: the loader reports an AXI error
task automatic test_load_error();
  for (int unsigned n = 0; n < 14; n++) begin
    cl_tb_job job = env.channel_job(2_000, env.random_mode(), 1'b0);
    if (n % 3 == 0) begin
      job.load_error = 1'b1;
      job.expect_kind = TB_EXPECT_LOAD_ERROR;
      job.label = {job.label, "; loader reports an AXI error"};
      if (n % 6 == 3) begin
        // The zero count would also call the page erased
        job.req.ctx.step = CL_STEP_HARD;
        job.req.src = CL_SRC_BUFFER;
        job.req.mode = CL_MODE_HARD;
        job.req.erased_check = 1'b1;
        job.zero_count = 3;
        job.label = {job.label, ", erased check set and zero count 3 (below the threshold)"};
      end
    end
    submit(job);
  end
  for (int unsigned n = 0; n < 8; n++) submit(env.channel_job(2_000, env.random_mode(), 1'b0));
  wait_idle();
endtask

// perf: cycles per iteration and sustained cycles per codeword per engine
task automatic test_perf();
  int unsigned count = (count_arg != 0) ? count_arg : 48;
  int unsigned first_job;
  real per_iteration_20;
  real per_iteration_10;
  real per_codeword;
  real worst;
  bit iteration_met;
  bit codeword_met;

  knobs_full_rate();

  set_iter_limit(CL_ITER_MAX);
  first_job = env.job_count;
  for (int unsigned n = 0; n < 4; n++) begin
    cl_tb_job job = env.channel_job(40_000, CL_MODE_HARD, 1'b0);
    if (job.converged || job.iterations != CL_ITER_MAX) env.fail("perf stimulus stopped before 20 iterations");
    submit(job);
  end
  wait_idle();
  perf_phase(first_job, CL_ITER_MAX, per_iteration_20, per_codeword);

  set_iter_limit(10);
  first_job = env.job_count;
  for (int unsigned n = 0; n < count; n++) begin
    cl_tb_job job = env.channel_job(40_000, CL_MODE_HARD, 1'b0);
    if (job.converged || job.iterations != 10) env.fail("perf stimulus stopped before 10 iterations");
    submit(job);
  end
  wait_idle();
  perf_phase(first_job, 10, per_iteration_10, per_codeword);

  // A phase without timed decodes reads as zero and misses its target
  worst = (per_iteration_20 > per_iteration_10) ? per_iteration_20 : per_iteration_10;
  iteration_met = per_iteration_20 > 0.0 && per_iteration_10 > 0.0 &&
                  worst <= real'(IterationCycleLimit);
  codeword_met = per_codeword > 0.0 && per_codeword <= real'(CodewordCycleLimit);
  $display("cycles per iteration: %0.1f (target <= %0d) %s", worst, IterationCycleLimit,
           iteration_met ? "PASS" : "MISS");
  $display("cycles per codeword per engine at 10 iterations: %0.1f (target <= %0d) %s",
           per_codeword, CodewordCycleLimit, codeword_met ? "PASS" : "MISS");
  if (!iteration_met) begin
    env.fail($sformatf("cycles per iteration %0.1f at 20 and %0.1f at 10 iterations, limit %0d",
                       per_iteration_20, per_iteration_10, IterationCycleLimit));
  end
  if (!codeword_met) begin
    env.fail($sformatf("cycles per codeword per engine %0.1f at 10 iterations, limit %0d",
                       per_codeword, CodewordCycleLimit));
  end
endtask

// Cycles from bank start to output start per iteration, and the spacing of
// output starts per engine once the pipeline is full (worst engine)
function automatic void perf_phase(int unsigned first_job, int unsigned iterations,
                                   output real per_iteration, output real per_codeword);
  int unsigned samples = 0;
  longint unsigned starts[CL_ENGINES][$];
  per_iteration = 0.0;
  per_codeword = 0.0;
  foreach (env.all_jobs[i]) begin
    cl_tb_job job = env.all_jobs[i];
    if (job.number >= first_job && job.output_seen && job.iterations == iterations) begin
      per_iteration += real'(job.output_cycle - job.start_cycle) / real'(iterations);
      samples++;
      starts[job.engine].push_back(job.output_cycle);
    end
  end
  if (samples != 0) per_iteration /= real'(samples);
  env.note($sformatf("cycles per iteration at %0d iterations: %0.1f over %0d decodes", iterations,
                     per_iteration, samples));
  for (int unsigned e = 0; e < CL_ENGINES; e++) begin
    int unsigned n = starts[e].size();
    real spacing = 0.0;
    starts[e].sort();
    if (n >= 3) spacing = real'(starts[e][n-1] - starts[e][1]) / real'(n - 2);
    if (spacing > per_codeword) per_codeword = spacing;
    if (n >= 3) begin
      env.note($sformatf("engine %0d: %0d codewords at %0d iterations, %0.1f cycles between output starts",
                         e, n, iterations, spacing));
    end
  end
endfunction

// ecc: single- and double-bit errors injected into every engine memory and
// the LLR banks, at the first and at a late iteration. Singles must leave
// the result bit-exact, doubles must stop the codeword with the memory and
// iteration count that the C model's schedule gives, and the engine must
// take the next codeword cleanly. Each case runs alone, so the event counts
// at cl_dmem's ports can be compared exactly: a faulty word counts once
// however often it is read. Every request is armed before its codeword is
// submitted, and the codeword must go to the armed engine. Requests for an
// iteration the decode does not run must be retired as missed.
task automatic test_ecc();
  cl_mem_e mems[5] = '{CL_MEM_LLR, CL_MEM_APP, CL_MEM_Q, CL_MEM_SIGN, CL_MEM_ROW};
  int unsigned rounds = (count_arg != 0) ? count_arg : 1;
  int unsigned cases = 0;
  int unsigned followed_on_engine = 0;
  int unsigned doubles = 0;
  int unsigned sweep_before;
  knobs_random();
  env.max_outstanding = 1;
  for (int unsigned round = 0; round < rounds; round++) begin
    foreach (mems[m]) begin
      for (int unsigned kind = 0; kind < 4; kind++) begin
        // kind 0/1: single at the first/a late iteration, 2/3: double
        bit double_bit = (kind >= 2);
        bit late = kind[0];
        ecc_case(mems[m], double_bit, late, followed_on_engine);
        cases++;
        if (double_bit) doubles++;
      end
    end
    // An APP error written in the last layer of the last iteration is
    // found only by the check sweep ahead of the output pass
    sweep_before = env.sweep_errors;
    ecc_sweep_case(followed_on_engine);
    cases++;
    doubles++;
    env.require(env.sweep_errors == sweep_before + 1, "APP error found by the check sweep");

    // A request armed during a decode waits for the next one
    ecc_next_decode_case(followed_on_engine);
    cases++;
    doubles++;

    // Requests the decode never reaches, among them the iteration that
    // phase 1 starts ahead of the stop decision
    for (int unsigned m = 1; m < $size(mems); m++) begin
      ecc_missed_case(mems[m], 1'b0);
      ecc_missed_case(mems[m], 1'b1);
      cases += 2;
    end
  end
  env.note($sformatf("%0d memory error cases, %0d doubles, %0d followed by a decode on the same engine",
                     cases, doubles, followed_on_engine));
  env.require(cases == rounds * 30, "every memory error case ran");
  env.require(followed_on_engine != 0, "a clean decode on the engine right after a double-bit error");
endtask

// Retired requests, as cl_regs sees them
int unsigned injections_missed;

initial injections_missed = 0;

always @(posedge clk) begin
  if (inject_missed) begin
    if (!inject.armed || inject_done) env.fail("inject_missed while not armed or with a flip");
    injections_missed++;
  end
end

// A codeword that runs at least five iterations
function automatic cl_tb_job ecc_job();
  cl_tb_job job;
  for (int unsigned attempt = 0; attempt < 40; attempt++) begin
    job = env.channel_job(6_000 + env.rng.below(10_000), CL_MODE_HARD, 1'b0);
    if (job.iterations >= 5) return job;
  end
  return env.channel_job(40_000, CL_MODE_HARD, 1'b0);
endfunction

// Iteration (0-based) of the next phase-1 read of the column that the first
// APP write of an iteration writes: 0 when a later layer of the same
// iteration reads it, 1 when only the next iteration does
function automatic int unsigned app_reread_delay();
  for (int unsigned e = 1; e < CL_EDGES; e++) begin
    if (CL_EDGE_COLUMN[e] == CL_EDGE_COLUMN[0]) return 0;
  end
  return 1;
endfunction

function automatic bit engine_memory(cl_mem_e mem);
  return mem != CL_MEM_LLR;
endfunction

function automatic string ecc_label(cl_mem_e mem, bit double_bit, bit at_iter, int unsigned iter);
  return $sformatf("%s-bit error in %s%s", double_bit ? "double" : "single", mem.name(),
                   at_iter ? $sformatf(" at iteration %0d", iter) : " on the next write");
endfunction

// Arms the injection, submits the job and waits until it and two more
// decodes end
task automatic ecc_case(cl_mem_e mem, bit double_bit, bit late, inout int unsigned followed);
  cl_tb_job job = ecc_job();
  int unsigned model_iterations = job.iterations;
  bit at_iter = engine_memory(mem);
  int unsigned iter = 0;
  int unsigned engine;
  int unsigned taken = env.injections_taken;
  int unsigned corrected_before[CL_ENGINES];
  int unsigned uncorrected_before[CL_ENGINES];
  int unsigned want_corrected;
  int unsigned want_uncorrected;

  // A late single lands where the next iteration still reads it; a late
  // double in APP and Q goes into the last iteration, and in the edge signs
  // and rows into the one before, which the last iteration reads
  if (at_iter && late) begin
    if (!double_bit || mem == CL_MEM_SIGN || mem == CL_MEM_ROW) iter = model_iterations - 2;
    else iter = model_iterations - 1;
  end
  if (mem == CL_MEM_LLR && late) begin
    // The LLR bank has no iterations: the late case is a soft codeword
    job = env.channel_job(8_000, CL_MODE_SOFT3, 1'b0);
    model_iterations = job.iterations;
  end

  job.label = {job.label, "; ", ecc_label(mem, double_bit, at_iter, iter)};
  if (double_bit) begin
    job.expect_kind = TB_EXPECT_MEM_ERROR;
    job.expect_mem = mem;
    case (mem)
      CL_MEM_LLR: job.expect_iterations = 0;
      CL_MEM_APP: begin
        job.expect_iterations = iter + 1 + app_reread_delay();
        if (job.expect_iterations > model_iterations) job.expect_iterations = model_iterations;
      end
      CL_MEM_Q: job.expect_iterations = iter + 1;
      default: job.expect_iterations = iter + 2;
    endcase
  end
  want_corrected = double_bit ? 0 : 1;
  want_uncorrected = double_bit ? 1 : 0;

  foreach (corrected_before[e]) begin
    corrected_before[e] = env.corrected_events[mem][e];
    uncorrected_before[e] = env.uncorrected_events[mem][e];
  end

  // Armed ahead of the codeword, which the armed engine then takes
  engine = env.rng.below(CL_ENGINES);
  arm_inject(mem, engine, double_bit, at_iter, iter);
  submit(job);
  while (!job.done) @(posedge clk);
  if (int'(job.bank[CL_BANK_BITS-1]) != engine) begin
    env.fail($sformatf("%s (job #%0d): loaded into bank %0d, not on armed engine %0d", job.label,
                       job.number, job.bank, engine));
  end

  ecc_follow(job, engine, double_bit, followed);
  ecc_check_taken(job, engine, taken);
  for (int unsigned e = 0; e < CL_ENGINES; e++) begin
    int unsigned corrected = env.corrected_events[mem][e] - corrected_before[e];
    int unsigned uncorrected = env.uncorrected_events[mem][e] - uncorrected_before[e];
    int unsigned want_c = (e == engine) ? want_corrected : 0;
    int unsigned want_u = (e == engine) ? want_uncorrected : 0;
    if (corrected != want_c || uncorrected != want_u) begin
      env.fail($sformatf("%s (job #%0d) on engine %0d: engine %0d saw %0d corrected and %0d uncorrected %s events, expected %0d and %0d",
                         job.label, job.number, engine, e, corrected, uncorrected, mem.name(),
                         want_c, want_u));
    end
  end
  env.note($sformatf("%s on engine %0d: model %0d iterations, done", job.label, engine,
                     model_iterations));
endtask

// The next codewords must decode cleanly
task automatic ecc_follow(cl_tb_job job, int unsigned engine, bit double_bit,
                          inout int unsigned followed);
  cl_tb_job next[2];
  foreach (next[i]) begin
    next[i] = env.channel_job(2_000 + env.rng.below(8_000), env.random_mode(), 1'b0);
    next[i].label = {next[i].label, "; after ", job.label};
    submit(next[i]);
    while (!next[i].done) @(posedge clk);
    if (double_bit && next[i].started && next[i].engine == engine) followed++;
  end
  wait_idle();
endtask

// Exactly one write took the injection; a request left armed is withdrawn
task automatic ecc_check_taken(cl_tb_job job, int unsigned engine, int unsigned taken);
  if (env.injections_taken != taken + 1) begin
    env.fail($sformatf("%s on engine %0d: injection taken %0d times", job.label, engine,
                       env.injections_taken - taken));
    inject_next = '0;
    inject_load = 1'b1;
    repeat (2) @(posedge clk);
  end
endtask

// Double-bit error armed while the last layer of the last iteration
// streams, so it lands in an APP column that no later read of the decode
// uses and the check sweep finds it
task automatic ecc_sweep_case(inout int unsigned followed);
  cl_tb_job job = ecc_job();
  int unsigned model_iterations = job.iterations;
  int unsigned engine;
  int unsigned taken = env.injections_taken;
  int unsigned corrected_before;
  int unsigned uncorrected_before;
  job.label = {job.label, "; double-bit error in APP on the next write once the last layer of the last iteration streams"};
  job.expect_kind = TB_EXPECT_MEM_ERROR;
  job.expect_mem = CL_MEM_APP;
  job.expect_iterations = model_iterations;
  submit(job);
  while (!job.started) @(posedge clk);
  engine = job.engine;
  corrected_before = env.corrected_events[CL_MEM_APP][engine];
  uncorrected_before = env.uncorrected_events[CL_MEM_APP][engine];
  while (!(probe_streaming[engine] && probe_last_layer[engine] &&
           int'(probe_iteration[engine]) == model_iterations - 1)) begin
    @(posedge clk);
    if (job.done) break;
  end
  arm_inject(CL_MEM_APP, engine, 1'b1, 1'b0, 0);
  while (!job.done) @(posedge clk);
  ecc_follow(job, engine, 1'b1, followed);
  ecc_check_taken(job, engine, taken);
  if (env.corrected_events[CL_MEM_APP][engine] != corrected_before ||
      env.uncorrected_events[CL_MEM_APP][engine] != uncorrected_before + 1) begin
    env.fail($sformatf("%s (job #%0d): %0d corrected and %0d uncorrected APP events", job.label,
                       job.number, env.corrected_events[CL_MEM_APP][engine] - corrected_before,
                       env.uncorrected_events[CL_MEM_APP][engine] - uncorrected_before));
  end
endtask

// Armed while a codeword decodes on the engine, for an iteration that
// codeword still runs: the request belongs to the next codeword the engine
// takes, so the running one decodes cleanly and the next one stops
task automatic ecc_next_decode_case(inout int unsigned followed);
  cl_tb_job running = ecc_job();
  cl_tb_job job = ecc_job();
  int unsigned engine;
  int unsigned iter = running.iterations - 1;
  int unsigned taken = env.injections_taken;
  if (iter >= job.iterations) iter = job.iterations - 1;
  running.label = {running.label, "; decoding while a request for the next codeword is armed"};
  job.label = {job.label, "; ", ecc_label(CL_MEM_APP, 1'b1, 1'b1, iter),
               " armed during the codeword before"};
  job.expect_kind = TB_EXPECT_MEM_ERROR;
  job.expect_mem = CL_MEM_APP;
  job.expect_iterations = iter + 1 + app_reread_delay();
  if (job.expect_iterations > job.iterations) job.expect_iterations = job.iterations;
  submit(running);
  while (!running.started) @(posedge clk);
  engine = running.engine;
  arm_inject(CL_MEM_APP, engine, 1'b1, 1'b1, iter);
  while (!running.done) @(posedge clk);
  env.require(env.injections_taken == taken, "no flip in the codeword that was decoding when armed");
  submit(job);
  while (!job.done) @(posedge clk);
  if (!job.started || job.engine != engine) begin
    env.fail($sformatf("%s (job #%0d): not decoded on armed engine %0d", job.label, job.number,
                       engine));
  end
  ecc_follow(job, engine, 1'b1, followed);
  ecc_check_taken(job, engine, taken);
endtask

// A converged codeword with an at_iter request for the iteration after its
// last (late) or one well past it. Phase 1 writes Q, signs and rows of the
// next iteration before the stop decision, and none of those writes may
// take the flip. The request must be retired as missed once, without a
// flip or an event, and must not move on to the following codewords, even
// those that run the iteration.
task automatic ecc_missed_case(cl_mem_e mem, bit late);
  cl_tb_job job;
  cl_tb_job next[2];
  int unsigned iter;
  int unsigned engine = env.rng.below(CL_ENGINES);
  int unsigned taken = env.injections_taken;
  int unsigned missed = injections_missed;
  int unsigned corrected_before[CL_ENGINES];
  int unsigned uncorrected_before[CL_ENGINES];

  for (int unsigned attempt = 0; attempt < 200; attempt++) begin
    job = env.channel_job(3_000 + env.rng.below(6_000), CL_MODE_HARD, 1'b0);
    if (job.converged && job.iterations >= 3 && job.iterations + 3 < env.iter_limit) break;
  end
  env.require(job.converged && job.iterations + 3 < env.iter_limit,
              "a converged codeword for a missed request");
  iter = late ? job.iterations : job.iterations + 2;
  job.label = {job.label, "; ", ecc_label(mem, 1'b1, 1'b1, iter), " beyond the decode"};
  foreach (corrected_before[e]) begin
    corrected_before[e] = env.corrected_events[mem][e];
    uncorrected_before[e] = env.uncorrected_events[mem][e];
  end

  arm_inject(mem, engine, 1'b1, 1'b1, iter);
  submit(job);
  while (!job.done) @(posedge clk);
  if (!job.started || job.engine != engine) begin
    env.fail($sformatf("%s (job #%0d): not decoded on armed engine %0d", job.label, job.number,
                       engine));
  end

  // Codewords that run the iteration must not take it
  foreach (next[i]) begin
    for (int unsigned attempt = 0; attempt < 40; attempt++) begin
      next[i] = env.channel_job(10_000 + env.rng.below(10_000), CL_MODE_HARD, 1'b0);
      if (next[i].iterations > iter + 2) break;
    end
    next[i].label = {next[i].label, "; after ", job.label};
    submit(next[i]);
    while (!next[i].done) @(posedge clk);
  end
  wait_idle();

  if (env.injections_taken != taken || injections_missed != missed + 1) begin
    env.fail($sformatf("%s (job #%0d) on engine %0d: %0d flips and %0d misses, expected 0 and 1",
                       job.label, job.number, engine, env.injections_taken - taken,
                       injections_missed - missed));
  end
  for (int unsigned e = 0; e < CL_ENGINES; e++) begin
    if (env.corrected_events[mem][e] != corrected_before[e] ||
        env.uncorrected_events[mem][e] != uncorrected_before[e]) begin
      env.fail($sformatf("%s (job #%0d): %s events on engine %0d", job.label, job.number,
                         mem.name(), e));
    end
  end

  env.require(!inject.armed, "request disarmed after the miss");
  env.note($sformatf("%s on engine %0d: model %0d iterations, missed", job.label, engine,
                     job.iterations));
endtask
