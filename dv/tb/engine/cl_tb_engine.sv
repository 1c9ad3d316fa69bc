// Unit testbench of cl_dmem and cl_ldpc
`timescale 1ns / 100ps

module cl_tb_engine;

  import cl_pkg::*;
  import cl_code_pkg::*;
  import cl_ldpc_pkg::*;
  import cl_model_dpi_pkg::*;
  import cl_tb_engine_pkg::*;

  localparam int unsigned ColumnSpacing = (CL_Z > 256) ? CL_Z / 256 : 1;
  localparam longint unsigned StallLimit = 200_000;
  localparam longint unsigned CycleLimit = 5_000_000;
  localparam int unsigned FailLimit = 200;
  localparam realtime ClockPeriod = 2.6;

  // Throughput targets of the perf test
  localparam int unsigned IterationCycleLimit = 350;
  localparam int unsigned CodewordCycleLimit = 3_700;

  // Clock and reset
  `include "cl_tb_clock.svh"

  // Configuration
  cl_cfg_t cfg;

  // Decode requests and events
  logic         dec_req_valid;
  logic         dec_req_ready;
  cl_dec_req_t  dec_req;
  logic         dmem_evt_valid;
  logic         dmem_evt_ready;
  cl_dmem_evt_t dmem_evt;

  // Loader
  logic           load_valid;
  logic           load_ready;
  cl_load_cmd_t   load_cmd;
  logic           bank_wr_valid;
  cl_bank_write_t bank_wr;
  logic           load_done_valid;
  logic           load_done_ready;
  cl_load_done_t  load_done;

  // Between cl_dmem and cl_ldpc
  logic [CL_ENGINES-1:0]                      eng_start_valid;
  logic [CL_ENGINES-1:0]                      eng_start_ready;
  cl_eng_start_t [CL_ENGINES-1:0]             eng_start;
  logic [CL_ENGINES-1:0]                      eng_llr_rd_en;
  logic [CL_ENGINES-1:0]                      eng_llr_rd_bank;
  cl_column_t [CL_ENGINES-1:0]                eng_llr_rd_column;
  logic [CL_ENGINES-1:0][CL_Z*CL_LLR_BITS-1:0] eng_llr_rd_data;
  logic [CL_ENGINES-1:0]                      eng_llr_rd_uncorrected;
  cl_emem_req_t [CL_ENGINES-1:0]              emem_req;
  cl_emem_rsp_t [CL_ENGINES-1:0]              emem_rsp_dmem;
  cl_emem_rsp_t [CL_ENGINES-1:0]              emem_rsp;

  // Aborts are driven here in place of the tie-off in cl_dmem
  cl_ldpc_abort_t abort_drive[CL_ENGINES];

  always_comb begin
    for (int e = 0; e < CL_ENGINES; e++) begin
      emem_rsp[e] = emem_rsp_dmem[e];
      emem_rsp[e].abort_req = abort_drive[e];
    end
  end

  // Post side
  logic                          bank_release_valid;
  cl_bank_t                      bank_release;
  logic [CL_ENGINES-1:0]         out_valid;
  logic [CL_ENGINES-1:0]         out_ready;
  cl_dec_head_t [CL_ENGINES-1:0] out_head;
  cl_dec_beat_t [CL_ENGINES-1:0] out_beat;
  logic [CL_ENGINES-1:0]         decode_done;
  logic [CL_ENGINES-1:0]         stall;
  logic                          post_ready[CL_ENGINES];

  // Error log of cl_dmem
  logic    log_valid;
  logic    log_ready;
  cl_log_t log_entry;

  // Error injection as cl_regs drives it: armed until the write that takes
  // it, or until the decode it was bound to ends short of its iteration
  cl_inject_t     inject;
  logic           inject_done;
  logic           inject_missed;
  cl_mem_events_t mem_corrected;
  cl_mem_events_t mem_uncorrected;

  // The scheduler's abort stays idle here; the abort run drives the engine
  // request directly
  logic dmem_abort_ack;

  always_comb begin
    for (int e = 0; e < CL_ENGINES; e++) out_ready[e] = post_ready[e];
  end

  cl_dmem u_dmem (
    .clk_i               (clk),
    .rst_ni              (rst_n),
    .cfg_i               (cfg),
    .dec_req_valid_i     (dec_req_valid),
    .dec_req_ready_o     (dec_req_ready),
    .dec_req_i           (dec_req),
    .dmem_evt_valid_o    (dmem_evt_valid),
    .dmem_evt_ready_i    (dmem_evt_ready),
    .dmem_evt_o          (dmem_evt),
    .load_valid_o        (load_valid),
    .load_ready_i        (load_ready),
    .load_o              (load_cmd),
    .bank_wr_valid_i     (bank_wr_valid),
    .bank_wr_i           (bank_wr),
    .load_done_valid_i   (load_done_valid),
    .load_done_ready_o   (load_done_ready),
    .load_done_i         (load_done),
    .eng_start_valid_o   (eng_start_valid),
    .eng_start_ready_i   (eng_start_ready),
    .eng_start_o         (eng_start),
    .eng_llr_rd_en_i     (eng_llr_rd_en),
    .eng_llr_rd_bank_i   (eng_llr_rd_bank),
    .eng_llr_rd_column_i (eng_llr_rd_column),
    .eng_llr_rd_data_o   (eng_llr_rd_data),
    .eng_llr_rd_uncorrected_o(eng_llr_rd_uncorrected),
    .emem_req_i          (emem_req),
    .emem_rsp_o          (emem_rsp_dmem),
    .bank_release_valid_i(bank_release_valid),
    .bank_release_i      (bank_release),
    .log_valid_o         (log_valid),
    .log_ready_i         (log_ready),
    .log_o               (log_entry),
    .inject_i            (inject),
    .inject_done_o       (inject_done),
    .inject_missed_o     (inject_missed),
    .mem_corrected_o     (mem_corrected),
    .mem_uncorrected_o   (mem_uncorrected),
    .abort_i             ('0),
    .abort_ack_o         (dmem_abort_ack)
  );

  cl_ldpc u_ldpc (
    .clk_i               (clk),
    .rst_ni              (rst_n),
    .cfg_i               (cfg),
    .eng_start_valid_i   (eng_start_valid),
    .eng_start_ready_o   (eng_start_ready),
    .eng_start_i         (eng_start),
    .eng_llr_rd_en_o     (eng_llr_rd_en),
    .eng_llr_rd_bank_o   (eng_llr_rd_bank),
    .eng_llr_rd_column_o (eng_llr_rd_column),
    .eng_llr_rd_data_i   (eng_llr_rd_data),
    .eng_llr_rd_uncorrected_i(eng_llr_rd_uncorrected),
    .emem_req_o          (emem_req),
    .emem_rsp_i          (emem_rsp),
    .out_valid_o         (out_valid),
    .out_ready_i         (out_ready),
    .out_head_o          (out_head),
    .out_beat_o          (out_beat),
    .decode_done_o       (decode_done),
    .stall_o             (stall)
  );

  // Test state
  cl_tb_env    env;
  int unsigned count_arg;
  bit       players_go;

  // Player knobs, set by the tests
  int unsigned req_gap_max;
  int unsigned load_ready_ppm;
  int unsigned load_delay_max;
  int unsigned column_gap_max;
  int unsigned evt_ready_ppm;
  int unsigned out_ready_low_ppm;
  int unsigned release_delay_max;

  // Counted between edges so every player sees the same cycle number
  always @(negedge clk) begin
    if (env != null) env.cycle++;
  end

  task automatic submit(cl_tb_job job);
    while (!env.try_submit(job)) @(posedge clk);
  endtask

  task automatic wait_idle();
    while (!env.idle()) @(posedge clk);
    repeat (20) @(posedge clk);
  endtask

  // Changes the iteration limit between decodes only, because the engines
  // sample it at decode start
  task automatic set_iter_limit(int unsigned limit);
    wait_idle();
    cfg.iter_limit = cl_iter_t'(limit);
    env.iter_limit = limit;
    @(posedge clk);
  endtask

  task automatic set_erased_threshold(int unsigned threshold);
    wait_idle();
    cfg.erased_threshold = 16'(threshold);
    env.erased_threshold = threshold;
    @(posedge clk);
  endtask

  // Request player (cl_sched side)
  initial begin : request_player
    cl_tb_rng player_rng;
    int unsigned gap;
    bit valid;
    dec_req_valid = 1'b0;
    dec_req = '0;
    valid = 1'b0;
    gap = 0;
    wait (players_go);
    player_rng = new(longint'(env.seed) * 16 + 1);
    forever begin
      @(posedge clk);
      if (valid && dec_req_ready) begin
        env.take_request();
        valid = 1'b0;
        gap = (req_gap_max == 0) ? 0 : player_rng.below(req_gap_max + 1);
      end
      if (!valid) begin
        if (gap != 0) gap--;
        else if (env.send_queue.size() != 0) begin
          valid = 1'b1;
          dec_req <= env.send_queue[0].req;
        end
      end
      dec_req_valid <= valid;
    end
  end

  // Event and log sink (cl_sched side)
  initial begin : event_player
    cl_tb_rng player_rng;
    dmem_evt_ready = 1'b0;
    log_ready = 1'b0;
    wait (players_go);
    player_rng = new(longint'(env.seed) * 16 + 2);
    forever begin
      @(posedge clk);
      if (dmem_evt_valid && dmem_evt_ready) env.take_event(dmem_evt);
      if (log_valid && log_ready) begin
        env.log_entries++;
        if (env.verbose) begin
          env.note($sformatf("dmem log: code %s job %0d gen %0d info %0h", log_entry.code.name(),
                             log_entry.job, log_entry.gen, log_entry.info));
        end
      end
      dmem_evt_ready <= player_rng.chance(evt_ready_ppm);
      log_ready <= player_rng.chance(evt_ready_ppm);
    end
  end

  // Loader player (cl_soft side): one load at a time, all 72 columns in
  // order, then load_done
  initial begin : load_player
    typedef enum int {
      LOAD_IDLE,
      LOAD_DELAY,
      LOAD_WRITE,
      LOAD_DONE
    } load_state_e;
    cl_tb_rng    player_rng;
    load_state_e state;
    cl_tb_job    job;
    bit          offered;
    longint unsigned offer_cycle;
    int unsigned delay;
    int unsigned column;
    int unsigned gap;
    cl_bank_t    bank;
    load_ready = 1'b0;
    bank_wr_valid = 1'b0;
    bank_wr = '0;
    load_done_valid = 1'b0;
    load_done = '0;
    state = LOAD_IDLE;
    job = null;
    offered = 1'b0;
    offer_cycle = 0;
    delay = 0;
    column = 0;
    gap = 0;
    bank = '0;
    wait (players_go);
    player_rng = new(longint'(env.seed) * 16 + 3);
    forever begin
      @(posedge clk);
      bank_wr_valid <= 1'b0;
      if (load_valid && !offered) begin
        offered = 1'b1;
        offer_cycle = env.cycle;
      end
      case (state)
        LOAD_IDLE: begin
          if (load_valid && load_ready) begin
            offered = 1'b0;
            bank = load_cmd.bank;
            job = env.take_load(load_cmd, offer_cycle);
            load_ready <= 1'b0;
            delay = (load_delay_max == 0) ? 0 : player_rng.below(load_delay_max + 1);
            state = LOAD_DELAY;
          end else begin
            load_ready <= player_rng.chance(load_ready_ppm);
          end
        end
        LOAD_DELAY: begin
          if (delay != 0) begin
            delay--;
          end else begin
            state = LOAD_WRITE;
            column = 0;
            gap = 0;
          end
        end
        LOAD_WRITE: begin
          if (gap != 0) begin
            gap--;
          end else begin
            bank_wr_valid <= 1'b1;
            bank_wr.bank <= bank;
            bank_wr.column <= cl_column_t'(column);
            bank_wr.llr <= (job == null) ? '0 : job.llr_column(column);
            env.progress();
            column++;
            gap = ColumnSpacing - 1 +
                ((column_gap_max == 0) ? 0 : player_rng.below(column_gap_max + 1));
            if (column == CL_COLUMNS) begin
              state = LOAD_DONE;
              load_done_valid <= 1'b1;
              load_done.bank <= bank;
              load_done.error <= (job == null) ? 1'b0 : job.load_error;
              load_done.zero_count <= (job == null) ? '0 : CL_ZERO_COUNT_BITS'(job.zero_count);
            end
          end
        end
        default: begin
          if (load_done_valid && load_done_ready) begin
            load_done_valid <= 1'b0;
            if (job != null) env.finish_load(job);
            state = LOAD_IDLE;
          end
        end
      endcase
    end
  end

  // Engine start, decode_done, stall and memory event monitor
  initial begin : start_monitor
    wait (players_go);
    forever begin
      @(posedge clk);
      for (int unsigned e = 0; e < CL_ENGINES; e++) begin
        if (eng_start_valid[e] && eng_start_ready[e]) env.take_start(e, eng_start[e]);
        if (decode_done[e]) env.decode_done_count[e]++;
        if (stall[e]) env.stall_cycles[e]++;
        for (int unsigned m = 0; m < CL_MEMS; m++) begin
          if (mem_corrected[m][e]) env.corrected_events[m][e]++;
          if (mem_uncorrected[m][e]) env.uncorrected_events[m][e]++;
        end
      end
    end
  end

  // Engine state seen by the memory error tests: the phase-2 stream, and
  // errors that the check sweep finds before an output pass
  logic     [CL_ENGINES-1:0] probe_streaming;
  cl_iter_t [CL_ENGINES-1:0] probe_iteration;
  logic     [CL_ENGINES-1:0] probe_last_layer;
  logic     [CL_ENGINES-1:0] probe_sweep_error;

  for (genvar g = 0; g < CL_ENGINES; g++) begin : g_probe
    assign probe_streaming[g] = u_ldpc.gen_engine[g].u_engine.u_ctrl.p2_active_q;
    assign probe_iteration[g] = u_ldpc.gen_engine[g].u_engine.u_ctrl.p2_iter_q;
    assign probe_last_layer[g] =
        (u_ldpc.gen_engine[g].u_engine.u_ctrl.p2_info_q.layer == 3'(CL_LAYERS - 1));
    assign probe_sweep_error[g] = u_ldpc.gen_engine[g].u_engine.u_out.check_end &&
                                  u_ldpc.gen_engine[g].u_engine.u_out.check_error_q;
  end

  always @(posedge clk) begin
    if (env != null && (|probe_sweep_error)) env.sweep_errors++;
  end

  // Injection player, the cl_regs side: a request stays armed until the
  // write that takes it
  cl_inject_t inject_next;
  bit         inject_load;

  initial begin : inject_player
    inject = '0;
    inject_load = 1'b0;
    forever begin
      @(posedge clk);
      if (inject_done) begin
        if (!inject.armed) env.fail("inject_done while not armed");
        inject.armed <= 1'b0;
        env.injections_taken++;
        env.inject_cycle = env.cycle;
      end
      if (inject_missed) inject.armed <= 1'b0;
      if (inject_load) begin
        inject <= inject_next;
        inject_load = 1'b0;
      end
    end
  end

  task automatic arm_inject(cl_mem_e mem, int unsigned engine, bit double_bit, bit at_iter,
                            int unsigned iter);
    inject_next = '{armed: 1'b1, mem: mem, engine: engine[0], double_bit: double_bit,
                    at_iter: at_iter, iter: cl_iter_t'(iter)};
    inject_load = 1'b1;
    @(posedge clk);
    @(posedge clk);
  endtask

  // Mostly short, sometimes long enough that both banks of an engine wait
  function automatic longint unsigned release_delay(cl_tb_rng player_rng);
    if (release_delay_max == 0) return 2;
    if (player_rng.chance(50_000)) return 1000 + player_rng.below(1000);
    return player_rng.below(release_delay_max + 1);
  endfunction

  // Post players (cl_post side), one per engine
  for (genvar g = 0; g < CL_ENGINES; g++) begin : g_post
    initial begin : post_player
      cl_tb_rng player_rng;
      int unsigned ready_ppm;
      bit first_valid_seen;
      post_ready[g] = 1'b0;
      ready_ppm = 1_000_000;
      first_valid_seen = 1'b0;
      wait (players_go);
      player_rng = new(longint'(env.seed) * 16 + 4 + g);
      forever begin
        @(posedge clk);
        if (out_valid[g] && !env.post_open[g] && !first_valid_seen) begin
          first_valid_seen = 1'b1;
          env.first_valid(out_head[g]);
        end
        if (out_valid[g] && post_ready[g]) begin
          if (env.take_beat(g, out_head[g], out_beat[g], release_delay(player_rng))) begin
            first_valid_seen = 1'b0;
            // Now and then a codeword crawls out, holding the engine's next init
            if (out_ready_low_ppm != 0 && player_rng.chance(100_000)) ready_ppm = 20_000;
            else ready_ppm = 1_000_000 - player_rng.below(out_ready_low_ppm + 1);
          end
        end
        post_ready[g] <= player_rng.chance(ready_ppm);
      end
    end
  end

  // Bank release, one per cycle
  initial begin : release_player
    cl_bank_t bank;
    bank_release_valid = 1'b0;
    bank_release = '0;
    wait (players_go);
    forever begin
      @(posedge clk);
      if (env.next_release(bank)) begin
        bank_release_valid <= 1'b1;
        bank_release <= bank;
      end else begin
        bank_release_valid <= 1'b0;
      end
    end
  end

  // Handshake rules at the DUT outputs
  for (genvar g = 0; g < CL_ENGINES; g++) begin : g_out_checks
    out_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
      (out_valid[g] && !out_ready[g]) |=> (out_valid[g] && $stable(out_head[g]) && $stable(out_beat[g])))
    else env.fail($sformatf("engine %0d output dropped or changed while stalled", g));

    out_known :
    assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown(out_valid[g]) && (!out_valid[g] || !$isunknown(out_beat[g])))
    else env.fail($sformatf("engine %0d output valid or beat unknown", g));
  end

  evt_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    (dmem_evt_valid && !dmem_evt_ready) |=> (dmem_evt_valid && $stable(dmem_evt)))
  else env.fail("dmem event dropped or changed while stalled");

  load_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    (load_valid && !load_ready) |=> (load_valid && $stable(load_cmd)))
  else env.fail("load command dropped or changed while stalled");

  handshake_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    !$isunknown({dec_req_ready, dmem_evt_valid, load_valid, load_done_ready, out_valid}))
  else env.fail("handshake signal unknown");

  // Nothing leaves the DUT while reset is held
  reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !(dmem_evt_valid || load_valid || (|out_valid)))
  else env.fail("valid output during reset");

  // Watchdog
  initial begin : watchdog
    wait (players_go);
    forever begin
      @(posedge clk);
      if (env.cycle > CycleLimit || env.failed > FailLimit) begin
        env.fail($sformatf("stopped at cycle %0d with %0d failures", env.cycle, env.failed));
        env.report_open();
        finish_test();
      end
      if (!env.idle() && env.cycle - env.last_progress > StallLimit) begin
        env.fail($sformatf("no progress for %0d cycles with %0d requests open", StallLimit,
                           env.live.size()));
        env.report_open();
        finish_test();
      end
    end
  end

  // Requests an abort on one engine and waits for the acknowledge
  task automatic abort_engine(int unsigned engine, cl_jobref_t owner, output bit stopped,
                              output int unsigned latency);
    abort_drive[engine] <= '{valid: 1'b1, owner: owner};
    latency = 0;
    do begin
      @(posedge clk);
      latency++;
    end while (!emem_req[engine].abort_ack.ack);
    stopped = emem_req[engine].abort_ack.stopped;
    abort_drive[engine] <= '0;
    if (stopped) env.take_abort(engine, owner, emem_req[engine].abort_ack.bank);
  endtask

  task automatic finish_test();
    env.final_checks();
    $display("%0d passed, %0d failed", env.passed, env.failed);
    if (env.failed != 0) $fatal(1, "test %s seed %0d failed", env.test_name, env.seed);
    $finish;
  endtask

  `include "cl_tb_engine_tests.svh"

  // Main sequence
  initial begin : main
    string test_name;
    int unsigned seed;
    players_go = 1'b0;
    rst_n = 1'b1;
    foreach (abort_drive[e]) abort_drive[e] = '0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("count=%d", count_arg)) count_arg = 0;
    env = new(test_name, seed, $test$plusargs("verbose"));
    $display("test %s seed %0d, Z = %0d", test_name, seed, CL_Z);
    if (cl_dpi_z() != CL_Z) $fatal(1, "C model built for Z = %0d, RTL for Z = %0d", cl_dpi_z(), CL_Z);
    if (!env.code_tables_agree()) $fatal(1, "code package and the C model's code header differ");

    cfg = '0;
    cfg.enable = 1'b1;
    cfg.erased_threshold = 16'd256;
    cfg.retry_limit = 6'd8;
    cfg.retry_length = {6'd1, 6'd1, 6'd1};
    cfg.iter_limit = cl_iter_t'(CL_ITER_MAX);
    cfg.soft_step = 8'd4;
    cfg.sweep_step = 8'd2;
    cfg.restart_limit = 2'd2;
    env.iter_limit = CL_ITER_MAX;
    env.erased_threshold = 256;
    knobs_random();

    // Reset falls after time zero so the asynchronous reset sees an edge
    #0.5;
    reset_dut(10);
    repeat (3) @(posedge clk);
    players_go = 1'b1;

    case (test_name)
      "random": test_random();
      "limit": test_limit();
      "wrong": test_wrong();
      "saturate": test_saturate();
      "early_stop": test_early_stop();
      "stop_rule": test_stop_rule();
      "abort": test_abort();
      "erased": test_erased();
      "load_error": test_load_error();
      "perf": test_perf();
      "ecc": test_ecc();
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    wait_idle();
    finish_test();
  end

endmodule
