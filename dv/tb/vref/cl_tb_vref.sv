// Unit testbench of cl_vref
`timescale 1ns / 100ps

module cl_tb_vref;

  import cl_pkg::*;
  import cl_valley_pkg::*;

  import "DPI-C" function void cl_tb_vref_seed(input int unsigned seed);
  import "DPI-C" function int unsigned cl_tb_vref_random();
  import "DPI-C" function int unsigned cl_tb_vref_n();
  import "DPI-C" function int unsigned cl_tb_vref_ones(input bit [127:0] data);
  import "DPI-C" function void cl_tb_vref_beat(
    input int unsigned ones,
    output bit [127:0] data
  );
  import "DPI-C" function void cl_tb_vref_set_ones(
    input int unsigned slot,
    input int unsigned position,
    input int unsigned ones
  );
  import "DPI-C" function longint unsigned cl_tb_vref_search(
    input int unsigned page_type,
    input int unsigned sweep_step,
    input longint unsigned center
  );
  import "DPI-C" function void cl_tb_vref_exit(input int code);

  localparam int unsigned Beats = CL_SENSE_BEATS;
  localparam int unsigned SweepRoles = CL_SWEEP_SENSES_MAX;
  localparam longint unsigned CycleLimit = 50_000_000;
  localparam realtime ClockPeriod = 2.6;

  typedef enum int {
    PROFILE_RANDOM,
    PROFILE_VALLEY,
    PROFILE_TIES,
    PROFILE_FLAT,
    PROFILE_EXTREME,
    PROFILE_RISING,
    PROFILE_FALLING
  } profile_e;

  localparam int unsigned Profiles = 7;

  // Clock, reset and checks
  `include "cl_tb_clock.svh"
  `include "cl_tb_check.svh"

  // Design under test
  cl_cfg_t        cfg;
  logic           tap_valid;
  logic           tap_ready;
  cl_sense_tap_t  tap;
  logic           count_valid;
  cl_vref_count_t count;
  logic           req_valid;
  logic           req_ready;
  cl_valley_req_t req;
  logic           rsp_valid;
  logic           rsp_ready;
  cl_valley_rsp_t rsp;

  cl_vref dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .cfg_i             (cfg),
      .tap_valid_i       (tap_valid),
      .tap_ready_i       (tap_ready),
      .tap_i             (tap),
      .count_valid_o     (count_valid),
      .count_o           (count),
      .valley_req_valid_i(req_valid),
      .valley_req_ready_o(req_ready),
      .valley_req_i      (req),
      .valley_rsp_valid_o(rsp_valid),
      .valley_rsp_ready_i(rsp_ready),
      .valley_rsp_o      (rsp)
  );

  // Test and seed
  string       test_name;
  int unsigned seed;

  function automatic void finish();
    $display("%0d passed, %0d failed", passed, failed);
    cl_tb_vref_exit((failed == 0 && passed != 0) ? 0 : 1);
  endfunction

  function automatic int unsigned rnd(int unsigned range);
    return (range == 0) ? 0 : cl_tb_vref_random() % range;
  endfunction

  function automatic int unsigned page_levels(cl_page_type_e page_type);
    return (page_type == CL_PAGE_MIDDLE) ? 3 : 2;
  endfunction

  // Knobs, in percent
  int unsigned tap_gap;
  int unsigned tap_stall;
  int unsigned rsp_stall;

  // Sense responses on the tap
  typedef struct {
    cl_jobref_t  owner;
    cl_role_t    role;
    bit          ok;
    int unsigned beats;
    bit          last_alone;
    int          ones;
  } response_t;

  response_t responses[$];
  bit        tap_busy;

  task automatic send_tap(cl_sense_tap_t value);
    while (rnd(
        100
    ) < tap_gap) begin
      tap_valid = 1'b0;
      tap.data = {
        cl_tb_vref_random(), cl_tb_vref_random(), cl_tb_vref_random(), cl_tb_vref_random()
      };
      @(negedge clk);
    end
    tap_valid = 1'b1;
    tap = value;
    @(posedge clk);
    while (!tap_ready) @(posedge clk);
    @(negedge clk);
    tap_valid = 1'b0;
  endtask

  task automatic drive_response(response_t r);
    int unsigned   base;
    int unsigned   extra;
    int unsigned   rotate;
    bit [127:0]    data;
    cl_sense_tap_t value;
    if (r.ones >= 0) begin
      base   = int'(r.ones) / Beats;
      extra  = int'(r.ones) % Beats;
      rotate = rnd(Beats);
    end
    for (int unsigned b = 0; b < r.beats; b++) begin
      if (r.ones >= 0) begin
        cl_tb_vref_beat(base + (((b + rotate) % Beats) < extra ? 1 : 0), data);
      end else begin
        data = {cl_tb_vref_random(), cl_tb_vref_random(), cl_tb_vref_random(), cl_tb_vref_random()};
      end
      value = '0;
      value.owner = r.owner;
      value.role = r.role;
      value.soft_slot = cl_soft_slot_t'(rnd(CL_SOFT_SLOTS));
      value.beat = CL_SENSE_BEAT_BITS'(b);
      value.data_valid = 1'b1;
      value.last = (b == r.beats - 1) && !r.last_alone;
      value.ok = value.last ? r.ok : 1'(rnd(2));
      value.data = data;
      send_tap(value);
    end
    if (r.last_alone || r.beats == 0) begin
      value = '0;
      value.owner = r.owner;
      value.role = r.role;
      value.beat = CL_SENSE_BEAT_BITS'(rnd(Beats));
      value.last = 1'b1;
      value.ok = r.ok;
      value.data = {
        cl_tb_vref_random(), cl_tb_vref_random(), cl_tb_vref_random(), cl_tb_vref_random()
      };
      send_tap(value);
    end
  endtask

  initial begin : tap_driver
    tap_valid = 1'b0;
    tap = '0;
    tap_busy = 1'b0;
    @(posedge rst_n);
    forever begin
      @(negedge clk);
      while (responses.size() != 0) begin
        tap_busy = 1'b1;
        drive_response(responses.pop_front());
      end
      tap_busy = 1'b0;
    end
  end

  always @(negedge clk) begin
    tap_ready <= (rnd(100) >= tap_stall);
    rsp_ready <= (rnd(100) >= rsp_stall);
  end

  // Expected counts, from the C popcount of the tapped data
  typedef struct {
    cl_jobref_t      owner;
    cl_role_t        role;
    bit              ok;
    int unsigned     ones;
    longint unsigned due;
  } count_expect_t;

  typedef struct {
    bit          valid;
    cl_gen_t     gen;
    int unsigned ones;
  } shadow_t;

  count_expect_t count_expect   [      $];
  int unsigned   tap_ones;
  shadow_t       shadow         [CL_JOBS] [SweepRoles];
  int unsigned   counts_checked;

  always @(posedge clk) begin
    count_expect_t expect_count;
    int            index;
    if (rst_n) begin
      if (tap_valid && tap_ready) begin
        if (tap.data_valid) tap_ones += cl_tb_vref_ones(tap.data);
        if (tap.last) begin
          count_expect.push_back('{tap.owner, tap.role, tap.ok, tap_ones,
                                 cycle + CL_VREF_COUNT_LATENCY});
          tap_ones = 0;
        end
      end
      if (count_valid) begin
        if (count_expect.size() == 0) begin
          check(1'b0, "count without a response");
        end else begin
          expect_count = count_expect.pop_front();
          counts_checked++;
          check(
              count.owner == expect_count.owner && count.role == expect_count.role
                && count.ok == expect_count.ok && int'(count.ones) == expect_count.ones
                && cycle == expect_count.due,
              $sformatf(
              "count job %0d gen %0d role %0d: ok %0d ones %0d at %0d, expected ok %0d ones %0d at %0d",
              count.owner.job,
              count.owner.gen,
              count.role,
              count.ok,
              count.ones,
              cycle,
              expect_count.ok,
              expect_count.ones,
              expect_count.due
              ));
          index = int'(expect_count.role) - int'(CL_ROLE_VALLEY_BASE);
          if (expect_count.ok && index >= 0 && index < SweepRoles) begin
            shadow[expect_count.owner.job][index] = '{
                1'b1,
                expect_count.owner.gen,
                expect_count.ones
            };
          end
        end
      end
      if (count_expect.size() != 0 && count_expect[0].due < cycle) begin
        check(1'b0, $sformatf(
              "count of job %0d role %0d missing", count_expect[0].owner.job, count_expect[0].role
              ));
        void'(count_expect.pop_front());
      end
    end
  end

  // Valley requests and expected responses from cl_valley_search
  typedef struct {
    cl_jobref_t      owner;
    cl_offsets_t     best;
    longint unsigned due;
  } search_expect_t;

  cl_valley_req_t  requests         [      $];
  search_expect_t  search_expect    [      $];
  bit              head_seen;
  longint unsigned head_first;
  longint unsigned last_pop;
  int unsigned     searches_done;
  int unsigned     searches_on_time;
  int unsigned     searches_held;
  bit              shadow_stale;
  int unsigned     answers          [CL_JOBS];

  initial begin : request_driver
    req_valid = 1'b0;
    req = '0;
    @(posedge rst_n);
    forever begin
      @(negedge clk);
      if (requests.size() == 0) begin
        req_valid  = 1'b0;
        req.center = {cl_tb_vref_random(), cl_tb_vref_random()};
      end else begin
        req_valid = 1'b1;
        req = requests.pop_front();
        @(posedge clk);
        while (!req_ready) @(posedge clk);
      end
    end
  end

  always @(posedge clk) begin
    search_expect_t expect_search;
    longint unsigned best;
    longint unsigned first_due;
    shadow_t entry;
    if (rst_n) begin
      if (req_valid && req_ready) begin
        for (int unsigned slot = 0; slot < page_levels(req.page_type); slot++) begin
          for (int unsigned position = 0; position < CL_SWEEP_POSITIONS; position++) begin
            entry = shadow[req.owner.job][slot*CL_SWEEP_POSITIONS+position];
            if (!entry.valid || entry.gen != req.owner.gen) shadow_stale = 1'b1;
            cl_tb_vref_set_ones(slot, position, entry.ones);
          end
        end
        best = cl_tb_vref_search(req.page_type, cfg.sweep_step, {8'h00, req.center});
        search_expect.push_back('{req.owner, cl_offsets_t'(best[55:0]),
                                cycle + CL_VALLEY_SEARCH_LATENCY});
      end
      if (rsp_valid && !head_seen) begin
        head_seen  = 1'b1;
        head_first = cycle;
      end
      if (rsp_valid && rsp_ready) begin
        if (search_expect.size() == 0) begin
          check(1'b0, "response without a request");
        end else begin
          expect_search = search_expect.pop_front();
          first_due = (last_pop + 1 > expect_search.due) ? last_pop + 1 : expect_search.due;
          check(rsp.owner == expect_search.owner && rsp.best == expect_search.best, $sformatf(
                "search job %0d gen %0d: best %014h, expected %014h",
                rsp.owner.job,
                rsp.owner.gen,
                rsp.best,
                expect_search.best
                ));
          check(head_first == first_due, $sformatf(
                "response of job %0d first valid at %0d, expected %0d",
                rsp.owner.job,
                head_first,
                first_due
                ));
          if (head_first == expect_search.due) searches_on_time++;
          else searches_held++;
          searches_done++;
        end
        answers[rsp.owner.job]++;
        last_pop  = cycle;
        head_seen = 1'b0;
      end
      if (search_expect.size() != 0 && !head_seen && cycle > search_expect[0].due + 100_000) begin
        check(1'b0, "response missing");
        void'(search_expect.pop_front());
      end
    end
  end

  // Coverage of the write holding register and of the response queue
  int unsigned held_writes;
  int unsigned full_queue_cycles;

  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.u_table.hold_load) held_writes++;
      if (rsp_valid && !rsp_ready && search_expect.size() >= CL_VALLEY_SEARCHES)
        full_queue_cycles++;
    end
  end

  // Cycle limit
  always @(posedge clk) begin
    if (cycle > CycleLimit) begin
      check(1'b0, "cycle limit reached");
      finish();
    end
  end

  // Stimulus helpers
  function automatic void make_counts(profile_e profile,
                                      output int unsigned counts[CL_SWEEP_POSITIONS]);
    int unsigned n;
    int unsigned value;
    int unsigned valley;
    int unsigned scale;
    int unsigned delta;
    n = cl_tb_vref_n();
    unique case (profile)
      PROFILE_RANDOM: begin
        for (int k = 0; k < CL_SWEEP_POSITIONS; k++) counts[k] = rnd(n + 1);
      end
      PROFILE_VALLEY: begin
        valley = rnd(CL_VALLEY_BINS);
        scale  = 1 + rnd(n / 64);
        value  = rnd(n / 4);
        for (int k = 0; k < CL_SWEEP_POSITIONS; k++) begin
          counts[k] = value;
          delta = ((k > valley) ? k - valley : valley - k) * scale + rnd(scale);
          value = (value + delta > n) ? n : value + delta;
        end
      end
      PROFILE_TIES: begin
        for (int k = 0; k < CL_SWEEP_POSITIONS; k++) counts[k] = rnd(4);
      end
      PROFILE_FLAT: begin
        value = rnd(n + 1);
        for (int k = 0; k < CL_SWEEP_POSITIONS; k++) counts[k] = value;
      end
      PROFILE_EXTREME: begin
        for (int k = 0; k < CL_SWEEP_POSITIONS; k++) counts[k] = rnd(2) ? n : 0;
      end
      PROFILE_RISING: begin
        // Growing bins: the lowest smoothed sum is the first
        value = 0;
        scale = n / 32;
        for (int k = 0; k < CL_SWEEP_POSITIONS; k++) begin
          value += k * scale;
          counts[k] = value;
        end
      end
      default: begin
        // Shrinking bins: the lowest smoothed sum is the last
        value = n;
        scale = n / 32;
        for (int k = 0; k < CL_SWEEP_POSITIONS; k++) begin
          value -= (CL_SWEEP_POSITIONS - k) * scale;
          counts[k] = value;
        end
      end
    endcase
  endfunction

  // One good sweep sense per role of the page, ones set by the profile
  function automatic void make_sweep(cl_jobref_t owner, cl_page_type_e page_type, profile_e profile,
                                     bit shuffle, ref response_t list[$]);
    int unsigned counts[CL_SWEEP_POSITIONS];
    response_t   r;
    list.delete();
    for (int unsigned slot = 0; slot < page_levels(page_type); slot++) begin
      make_counts(profile, counts);
      for (int unsigned position = 0; position < CL_SWEEP_POSITIONS; position++) begin
        r.owner = owner;
        r.role = CL_ROLE_VALLEY_BASE + cl_role_t'(slot * CL_SWEEP_POSITIONS + position);
        r.ok = 1'b1;
        r.beats = Beats;
        r.last_alone = rnd(4) == 0;
        r.ones = int'(counts[position]);
        list.push_back(r);
      end
    end
    if (shuffle) list.shuffle();
  endfunction

  function automatic void forget(cl_job_t job);
    for (int unsigned index = 0; index < SweepRoles; index++) shadow[job][index].valid = 1'b0;
  endfunction

  function automatic bit sweep_seen(cl_jobref_t owner, int unsigned roles);
    for (int unsigned index = 0; index < roles; index++) begin
      if (!shadow[owner.job][index].valid || shadow[owner.job][index].gen != owner.gen) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic wait_sweep(cl_jobref_t owner, cl_page_type_e page_type);
    while (!sweep_seen(owner, page_levels(page_type) * CL_SWEEP_POSITIONS)) @(negedge clk);
  endtask

  function automatic cl_offsets_t random_center();
    cl_offsets_t center;
    for (int l = 0; l < CL_LEVELS; l++) center[l] = cl_offset_t'(rnd(256));
    return center;
  endfunction

  function automatic cl_offsets_t flat_center(int value);
    cl_offsets_t center;
    for (int l = 0; l < CL_LEVELS; l++) center[l] = cl_offset_t'(value);
    return center;
  endfunction

  function automatic void request(cl_jobref_t owner, cl_page_type_e page_type, cl_offsets_t center);
    cl_valley_req_t r;
    r.owner = owner;
    r.page_type = page_type;
    r.center = center;
    requests.push_back(r);
  endfunction

  task automatic wait_idle();
    do begin
      @(negedge clk);
    end while (responses.size() != 0 || tap_busy || count_expect.size() != 0 ||
               requests.size() != 0 || req_valid || search_expect.size() != 0);
  endtask

  // Sweep of one job, then its search delay cycles after the last count is
  // out, and with ask set the wait for its response
  task automatic search_job(cl_jobref_t owner, cl_page_type_e page_type, profile_e profile,
                            bit shuffle, cl_offsets_t center, bit ask = 1'b1,
                            int unsigned delay = 0);
    response_t list[$];
    int unsigned seen_before;
    forget(owner.job);
    make_sweep(owner, page_type, profile, shuffle, list);
    foreach (list[i]) responses.push_back(list[i]);
    wait_sweep(owner, page_type);
    repeat (delay) @(negedge clk);
    if (ask) begin
      seen_before = answers[owner.job];
      request(owner, page_type, center);
      while (answers[owner.job] == seen_before) @(negedge clk);
    end
  endtask

  function automatic cl_page_type_e random_page_type();
    return cl_page_type_e'(rnd(CL_PAGE_TYPES));
  endfunction

  function automatic cl_jobref_t jobref(int unsigned job, int unsigned gen);
    cl_jobref_t owner;
    owner.job = cl_job_t'(job);
    owner.gen = cl_gen_t'(gen);
    return owner;
  endfunction

  // Responses of any role, good or failed, in any shape
  function automatic response_t random_response();
    response_t r;
    r.owner = jobref(rnd(CL_JOBS), rnd(1 << CL_GEN_BITS));
    r.role = cl_role_t'(rnd(1 << CL_ROLE_BITS));
    r.ok = rnd(2);
    r.beats = r.ok ? Beats : rnd(4) == 0 ? 0 : 1 + rnd(Beats);
    r.last_alone = (r.beats == 0) || rnd(3) == 0;
    r.ones = -1;
    return r;
  endfunction

  // Tests
  task automatic test_count();
    response_t   r;
    int unsigned seen_before;
    seen_before = counts_checked;
    // Back to back, then with gaps and stalls
    for (int phase = 0; phase < 3; phase++) begin
      tap_gap   = (phase == 0) ? 0 : 25 * phase;
      tap_stall = (phase == 0) ? 0 : 20 * phase;
      for (int i = 0; i < 120; i++) begin
        r = random_response();
        if (i % 7 == 0) begin
          r.ok = 1'b1;
          r.beats = Beats;
          r.ones = rnd(cl_tb_vref_n() + 1);
        end
        if (i % 11 == 0) begin
          r.ok = 1'b0;
          r.beats = 1;
          r.last_alone = rnd(2);
        end
        responses.push_back(r);
      end
      wait_idle();
    end
    // All ones and no ones
    tap_gap = 0;
    tap_stall = 0;
    r = random_response();
    r.ok = 1'b1;
    r.beats = Beats;
    r.last_alone = 1'b0;
    r.ones = int'(cl_tb_vref_n());
    responses.push_back(r);
    r.ones = 0;
    r.last_alone = 1'b1;
    responses.push_back(r);
    wait_idle();
    check(counts_checked - seen_before == 3 * 120 + 2, $sformatf(
          "%0d counts checked", counts_checked - seen_before));
  endtask

  task automatic test_page_types();
    int unsigned steps[6] = '{0, 1, 2, 7, 128, 255};
    int unsigned gen;
    gen = 1;
    tap_gap = 10;
    tap_stall = 10;
    rsp_stall = 0;
    for (int step = 0; step < 6; step++) begin
      cfg.sweep_step = 8'(steps[step]);
      for (int page_type = 0; page_type < CL_PAGE_TYPES; page_type++) begin
        search_job(jobref(3 + page_type, gen), cl_page_type_e'(page_type), PROFILE_VALLEY, 1'b0,
                   random_center());
        gen++;
      end
      wait_idle();
    end
  endtask

  task automatic test_ties();
    cfg.sweep_step = 8'd3;
    for (int i = 0; i < 8; i++) begin
      search_job(jobref(10 + i, i), random_page_type(), (i % 2) ? PROFILE_TIES : PROFILE_FLAT, 1'b1,
                 random_center());
    end
    wait_idle();
  endtask

  task automatic test_saturation();
    // Centers at the ends, the minimum at either end bin
    int values[6] = '{127, -128, 126, 125, -127, 0};
    int unsigned sweeps[3] = '{255, 1, 2};
    int gen;
    gen = 0;
    for (int s = 0; s < 3; s++) begin
      cfg.sweep_step = 8'(sweeps[s]);
      for (int v = 0; v < 6; v++) begin
        search_job(jobref(20, gen), random_page_type(), PROFILE_FALLING, 1'b0, flat_center(values[v]
                   ));
        gen++;
        search_job(jobref(21, gen), random_page_type(), PROFILE_RISING, 1'b0, flat_center(values[v]
                   ));
        gen++;
      end
      wait_idle();
    end
    // Counts of 0 and N, the widest bins and sums
    cfg.sweep_step = 8'd17;
    for (int i = 0; i < 6; i++) begin
      search_job(jobref(22, i), random_page_type(), PROFILE_EXTREME, 1'b1, random_center());
    end
    wait_idle();
  endtask

  task automatic test_interleaved();
    // Two jobs whose sweep senses alternate, in any order, then both searches back to back
    response_t first[$];
    response_t second[$];
    cl_jobref_t a;
    cl_jobref_t b;
    cl_page_type_e type_a;
    cl_page_type_e type_b;
    cfg.sweep_step = 8'd5;
    rsp_stall = 50;
    for (int i = 0; i < 6; i++) begin
      a = jobref(30, i);
      b = jobref(31 + i % 2, 7 - i);
      type_a = random_page_type();
      type_b = random_page_type();
      forget(a.job);
      forget(b.job);
      make_sweep(a, type_a, PROFILE_VALLEY, 1'b1, first);
      make_sweep(b, type_b, PROFILE_RANDOM, 1'b1, second);
      while (first.size() != 0 || second.size() != 0) begin
        if (first.size() != 0 && (second.size() == 0 || rnd(2)))
          responses.push_back(first.pop_front());
        else responses.push_back(second.pop_front());
      end
      wait_sweep(a, type_a);
      wait_sweep(b, type_b);
      request(a, type_a, random_center());
      request(b, type_b, random_center());
      wait_idle();
    end
    rsp_stall = 0;
  endtask

  task automatic test_stale();
    // Stale counts before the fresh ones, good counts of other roles and
    // failed counts of the job's own roles after them
    response_t  r;
    cl_jobref_t owner;
    cfg.sweep_step = 8'd4;
    for (int i = 0; i < 4; i++) begin
      owner = jobref(40, 2 * i + 1);
      search_job(jobref(40, 2 * i), CL_PAGE_MIDDLE, PROFILE_RANDOM, 1'b1, random_center());
      wait_idle();
      forget(owner.job);
      search_job(owner, CL_PAGE_LOWER, PROFILE_VALLEY, 1'b1, random_center(), 1'b0);
      for (int position = 0; position < CL_SWEEP_POSITIONS; position++) begin
        r.owner = jobref(40, 2 * i);
        r.role = CL_ROLE_VALLEY_BASE + cl_role_t'(2 * CL_SWEEP_POSITIONS + position);
        r.ok = 1'b1;
        r.beats = Beats;
        r.last_alone = 1'b0;
        r.ones = rnd(1000);
        responses.push_back(r);
        r.owner = jobref(40, 2 * i + 2);
        r.role = CL_ROLE_VALLEY_BASE + cl_role_t'(position);
        r.ok = 1'b0;
        r.beats = 1 + rnd(Beats);
        r.ones = -1;
        responses.push_back(r);
        r.owner = owner;
        r.role = cl_role_t'(rnd(CL_ROLE_VALLEY_BASE));
        r.ok = 1'b1;
        r.beats = Beats;
        r.ones = -1;
        responses.push_back(r);
      end
      wait_idle();
      request(owner, CL_PAGE_LOWER, random_center());
      wait_idle();
    end
  endtask

  task automatic test_backpressure();
    // Four searches queued at once while no response is taken, then a slow
    // response side
    cl_page_type_e types[4];
    cfg.sweep_step = 8'd9;
    for (int round = 0; round < 3; round++) begin
      for (int i = 0; i < 4; i++) begin
        types[i] = random_page_type();
        search_job(jobref(50 + i, round), types[i], PROFILE_VALLEY, 1'b1, random_center(), 1'b0);
      end
      rsp_stall = 100;
      for (int i = 0; i < 4; i++) request(jobref(50 + i, round), types[i], random_center());
      repeat (40 * (round + 1)) @(negedge clk);
      rsp_stall = 80;
      wait_idle();
    end
    rsp_stall = 0;
  endtask

  // The last count of one job arrives while another job's search reads the
  // table, and the first job's search follows at once
  task automatic test_hold();
    response_t     list        [$];
    cl_jobref_t    first;
    cl_jobref_t    second;
    cl_page_type_e first_type;
    cl_page_type_e second_type;
    cl_role_t      last_role;
    int unsigned   seen_before;
    tap_gap = 0;
    tap_stall = 0;
    cfg.sweep_step = 8'd6;
    seen_before = held_writes;
    for (int i = 0; i < 8; i++) begin
      first = jobref(60, i);
      second = jobref(61 + i % 2, i + 3);
      first_type = random_page_type();
      second_type = random_page_type();
      search_job(first, first_type, PROFILE_VALLEY, 1'b1, random_center(), 1'b0);
      forget(second.job);
      make_sweep(second, second_type, PROFILE_RANDOM, 1'b1, list);
      last_role = list[list.size()-1].role;
      foreach (list[j]) responses.push_back(list[j]);
      do begin
        @(posedge clk);
      end while (
          !(tap_valid && tap_ready && tap.last && tap.owner == second && tap.role == last_role));
      @(negedge clk);
      request(first, first_type, random_center());
      wait_sweep(second, second_type);
      request(second, second_type, random_center());
      wait_idle();
    end
    check(held_writes - seen_before == 8, $sformatf(
          "%0d of 8 counts waited for a search", held_writes - seen_before));
  endtask

  // Several jobs at once with noise traffic. Each search starts as soon as
  // its last count is out, often while another search reads the table, and a
  // job is sensed again only after its response.
  int unsigned threads_running;
  bit          random_stop;

  task automatic random_thread(int unsigned thread);
    cl_jobref_t    owner;
    cl_page_type_e page_type;
    int unsigned   gen;
    gen = rnd(16);
    while (!random_stop) begin
      owner = jobref(thread + 8 * rnd(8), gen);
      gen++;
      page_type = random_page_type();
      search_job(owner, page_type, profile_e'(rnd(Profiles)), rnd(2), random_center(), 1'b1, rnd(2
                 ) ? 0 : rnd(2 * Beats));
      repeat (rnd(50)) @(negedge clk);
    end
    threads_running--;
  endtask

  task automatic test_random(int unsigned searches_wanted);
    int unsigned start;
    response_t   noise;
    start = searches_done;
    random_stop = 1'b0;
    cfg.sweep_step = 8'(1 + rnd(40));
    threads_running = 6;
    for (int unsigned t = 0; t < 6; t++) begin
      fork
        automatic int unsigned thread = t;
        random_thread(thread);
      join_none
    end
    while (searches_done - start < searches_wanted) begin
      // Noise off the jobs of the threads
      noise = random_response();
      noise.owner.job[2:0] = 3'(6 + rnd(2));
      responses.push_back(noise);
      repeat (rnd(
          2 * Beats
      )) begin
        @(negedge clk);
        tap_gap   = ((cycle / 20000) % 2) ? 15 : 0;
        tap_stall = ((cycle / 30000) % 2) ? 15 : 0;
        rsp_stall = ((cycle / 25000) % 3 == 0) ? 60 : 0;
      end
    end
    random_stop = 1'b1;
    while (threads_running != 0) @(negedge clk);
    rsp_stall = 0;
    wait_idle();
  endtask

  // Counts that a search must not use: the run has to end at the assertion
  task automatic test_stale_count(bit missing);
    response_t  list  [$];
    cl_jobref_t owner;
    cfg.sweep_step = 8'd2;
    search_job(jobref(5, 1), CL_PAGE_LOWER, PROFILE_VALLEY, 1'b0, random_center());
    wait_idle();
    owner = jobref(5, 2);
    make_sweep(owner, CL_PAGE_LOWER, PROFILE_VALLEY, 1'b0, list);
    if (missing) begin
      list.delete(5);
    end else begin
      list.push_back(list[3]);
      list[list.size()-1].owner = jobref(5, 1);
    end
    foreach (list[i]) responses.push_back(list[i]);
    wait_idle();
    request(owner, CL_PAGE_LOWER, random_center());
    repeat (2 * CL_VALLEY_SEARCH_LATENCY) @(negedge clk);
    check(1'b0, $sformatf("%s count was not caught", missing ? "missing" : "stale"));
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "all";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    cl_tb_vref_seed(seed);
    tap_ones = 0;
    counts_checked = 0;
    head_seen = 1'b0;
    last_pop = 0;
    searches_done = 0;
    searches_on_time = 0;
    searches_held = 0;
    shadow_stale = 1'b0;
    held_writes = 0;
    full_queue_cycles = 0;
    tap_gap = 0;
    tap_stall = 0;
    rsp_stall = 0;
    cfg = '0;
    for (int job = 0; job < CL_JOBS; job++) begin
      forget(cl_job_t'(job));
      answers[job] = 0;
    end

    if (cl_tb_vref_n() != CL_N) begin
      $display("C model built for N = %0d, RTL for N = %0d", cl_tb_vref_n(), CL_N);
      failed++;
      finish();
    end

    reset_dut(5);
    repeat (2) @(negedge clk);

    $display("test %s seed %0d, Z = %0d", test_name, seed, cl_code_pkg::CL_Z);
    case (test_name)
      "all": begin
        test_count();
        test_page_types();
        test_ties();
        test_saturation();
        test_interleaved();
        test_stale();
        test_backpressure();
        test_hold();
        test_random(60);
        check(!shadow_stale, "every search had fresh counts in the testbench's table");
        check(searches_on_time != 0, "no search answered at the fixed latency");
        check(searches_held != 0, "no response was held back");
        check(held_writes != 0, "no count waited for a search to finish its reads");
        check(full_queue_cycles != 0, "the response queue never filled");
        $display("counts %0d, searches %0d (%0d at %0d cycles, %0d held back), held writes %0d",
                 counts_checked, searches_done, searches_on_time, CL_VALLEY_SEARCH_LATENCY,
                 searches_held, held_writes);
      end
      "count": test_count();
      "hold": test_hold();
      "random": test_random(60);
      "stale": test_stale_count(1'b0);
      "missing": test_stale_count(1'b1);
      default: begin
        $display("unknown test %s", test_name);
        failed++;
      end
    endcase
    finish();
  end

endmodule
