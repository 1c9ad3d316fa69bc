// Decode dispatch over the LLR banks
//
// Decode requests wait in a soft and a hard queue, and the soft queue is
// served first. The head request takes a free bank on the engine with the
// least work ahead of it and its load command goes to the loader. When the
// load is done the bank is queued to its engine, or released with an event
// on a load error or an erased page. Engines take their banks in load
// completion order, and cl_post releases a bank once it is finished with it.
//
// An abort kills the job's queued requests, drops its banks as their loads
// finish or, once loaded, before they are shown to an engine, and then asks
// both engines to stop the job. A bank already shown to an engine must be
// taken first, because a start request is never taken back.
`include "cl_assert.svh"

module cl_dmem_dispatch
  import cl_code_pkg::*;
  import cl_pkg::*;
(
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    input  cl_cfg_t                                            cfg_i,
    input  logic                                               dec_req_valid_i,
    output logic                                               dec_req_ready_o,
    input  cl_dec_req_t                                        dec_req_i,
    output logic                                               dmem_evt_valid_o,
    input  logic                                               dmem_evt_ready_i,
    output cl_dmem_evt_t                                       dmem_evt_o,
    output logic                                               load_valid_o,
    input  logic                                               load_ready_i,
    output cl_load_cmd_t                                       load_o,
    input  logic                                               load_done_valid_i,
    output logic                                               load_done_ready_o,
    input  cl_load_done_t                                      load_done_i,
    output logic          [                    CL_ENGINES-1:0] eng_start_valid_o,
    input  logic          [                    CL_ENGINES-1:0] eng_start_ready_i,
    output cl_eng_start_t [                    CL_ENGINES-1:0] eng_start_o,
    input  logic                                               bank_release_valid_i,
    input  cl_bank_t                                           bank_release_i,
    output logic                                               log_valid_o,
    input  logic                                               log_ready_i,
    output cl_log_t                                            log_o,
    output logic          [CL_ENGINES*CL_BANKS_PER_ENGINE-1:0] bank_loading_o,
    output logic          [CL_ENGINES*CL_BANKS_PER_ENGINE-1:0] bank_decoding_o,
    input  cl_inject_t                                         inject_i,
    input  cl_abort_t                                          abort_i,
    output logic                                               abort_ack_o,
    output logic          [                    CL_ENGINES-1:0] eng_abort_valid_o,
    output cl_jobref_t                                         eng_abort_owner_o,
    input  logic          [                    CL_ENGINES-1:0] eng_abort_ack_i
);

  localparam int unsigned Engines = CL_ENGINES;
  localparam int unsigned PerEngine = CL_BANKS_PER_ENGINE;
  localparam int unsigned Banks = Engines * PerEngine;
  localparam int unsigned EngineBits = $clog2(Engines);
  localparam int unsigned SoftDepth = 4;
  localparam int unsigned HardDepth = CL_JOBS;
  localparam int unsigned ScoreBits = 3;
  localparam int unsigned InfoBits = 17;

  typedef logic [Banks-1:0] bank_set_t;
  typedef logic [EngineBits-1:0] engine_t;
  typedef logic [ScoreBits-1:0] score_t;

  // Abort in progress, from the cycle of the request
  logic       abort_active_q;
  cl_jobref_t abort_owner_q;
  logic       aborting;
  cl_jobref_t abort_owner;

  assign aborting = abort_i.valid || abort_active_q;
  assign abort_owner = abort_i.valid ? abort_i.owner : abort_owner_q;

  // Request queues
  logic        request_soft;
  logic        soft_push_ready;
  logic        hard_push_ready;
  logic        soft_valid;
  logic        hard_valid;
  logic        soft_alive;
  logic        hard_alive;
  logic        soft_live;
  logic        hard_live;
  cl_dec_req_t soft_head;
  cl_dec_req_t hard_head;
  logic        head_valid;
  cl_dec_req_t head;
  logic        allocate;

  assign request_soft = (dec_req_i.src == CL_SRC_SLOT) && (dec_req_i.mode != CL_MODE_HARD);
  assign dec_req_ready_o = request_soft ? soft_push_ready : hard_push_ready;

  // Four soft requests, as two in the RAM and two at the head
  cl_dmem_queue #(
      .T    (cl_dec_req_t),
      .K    (cl_jobref_t),
      .DEPTH(SoftDepth - 2)
  ) u_soft_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(dec_req_valid_i && request_soft),
      .push_ready_o(soft_push_ready),
      .push_data_i (dec_req_i),
      .push_key_i  (dec_req_i.ctx.owner),
      .pop_valid_o (soft_valid),
      .pop_ready_i (soft_valid && (!soft_alive || allocate)),
      .pop_data_o  (soft_head),
      .pop_alive_o (soft_alive),
      .kill_valid_i(aborting),
      .kill_key_i  (abort_owner)
  );

  // Every job can have its one decode waiting here, so a soft request never
  // queues behind hard ones outside the block.
  cl_dmem_queue #(
      .T    (cl_dec_req_t),
      .K    (cl_jobref_t),
      .DEPTH(HardDepth)
  ) u_hard_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(dec_req_valid_i && !request_soft),
      .push_ready_o(hard_push_ready),
      .push_data_i (dec_req_i),
      .push_key_i  (dec_req_i.ctx.owner),
      .pop_valid_o (hard_valid),
      .pop_ready_i (hard_valid && (!hard_alive || (allocate && !soft_live))),
      .pop_data_o  (hard_head),
      .pop_alive_o (hard_alive),
      .kill_valid_i(aborting),
      .kill_key_i  (abort_owner)
  );

  // Withdrawn requests leave the heads without a bank
  assign soft_live = soft_valid && soft_alive;
  assign hard_live = hard_valid && hard_alive;
  assign head_valid = soft_live || hard_live;
  assign head = soft_live ? soft_head : hard_head;

  // Bank states, one bit per bank in each set
  bank_set_t                                         free_q;
  bank_set_t                                         loading_q;
  bank_set_t                                         loaded_q;
  bank_set_t                                         decoding_q;
  bank_set_t                                         alloc_set;
  bank_set_t                                         done_ok_set;
  bank_set_t                                         done_fail_set;
  bank_set_t                                         start_set;
  bank_set_t                                         release_set;

  // Per-bank decode context
  cl_dec_ctx_t [  Banks-1:0]                         ctx_q;
  logic        [  Banks-1:0]                         erased_check_q;
  logic        [  Banks-1:0][CL_ZERO_COUNT_BITS-1:0] zero_count_q;

  // Engine choice
  logic        [Engines-1:0]                         engine_has_free;
  score_t      [Engines-1:0]                         engine_score;
  engine_t                                           rr_q;
  engine_t                                           alloc_engine;
  logic                                              alloc_index;
  cl_bank_t                                          alloc_bank;
  logic                                              any_free;

  // A bank that is loading or queued has a whole decode ahead of it, a
  // decoding bank only part of one, so the first weighs double.
  for (genvar e = 0; e < Engines; e++) begin : g_score
    logic [PerEngine-1:0] pending;
    logic [PerEngine-1:0] decoding;

    assign pending = loading_q[e*PerEngine+:PerEngine] | loaded_q[e*PerEngine+:PerEngine];
    assign decoding = decoding_q[e*PerEngine+:PerEngine];
    assign engine_has_free[e] = |free_q[e*PerEngine+:PerEngine];
    assign engine_score[e] = score_t'(2 * ($countones(pending))) + score_t'($countones(decoding));
  end

  // An armed injection into an engine's memories steers the next decode to
  // that engine whenever it has a free bank. Software cannot pick the engine
  // of a job, and without this a job run alone after the write would follow
  // the round robin and could miss the request every time.
  logic    inject_steer;
  engine_t inject_engine;

  assign inject_steer  = inject_i.armed && (inject_i.mem <= CL_MEM_ROW);
  assign inject_engine = engine_t'(inject_i.engine);

  // The flip itself is placed by the memories
  wire unused_inject;
  assign unused_inject = ^{inject_i.double_bit, inject_i.at_iter, inject_i.iter};

  always_comb begin
    engine_t engine;
    score_t  best_score;
    alloc_engine = rr_q;
    best_score = '1;
    any_free = 1'b0;
    for (int unsigned k = 0; k < Engines; k++) begin
      engine = rr_q + engine_t'(k);
      if (engine_has_free[engine] && (!any_free || engine_score[engine] < best_score)) begin
        any_free = 1'b1;
        alloc_engine = engine;
        best_score = engine_score[engine];
      end
    end
    if (inject_steer && engine_has_free[inject_engine]) alloc_engine = inject_engine;
  end

  assign alloc_index = !free_q[alloc_engine*PerEngine];
  assign alloc_bank  = {alloc_engine, alloc_index};

  // Load command
  logic         load_valid_q;
  cl_load_cmd_t load_q;

  assign allocate  = head_valid && any_free && (!load_valid_q || load_ready_i);
  assign alloc_set = allocate ? bank_set_t'(1) << alloc_bank : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_valid_q <= 1'b0;
      rr_q <= '0;
    end else begin
      if (allocate) begin
        load_valid_q <= 1'b1;
        rr_q <= alloc_engine + 1'b1;
      end else if (load_ready_i) begin
        load_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (allocate) begin
      load_q.bank <= alloc_bank;
      load_q.owner <= head.ctx.owner;
      load_q.src <= head.src;
      load_q.src_addr <= head.src_addr;
      load_q.soft_slot <= head.soft_slot;
      load_q.mode <= head.mode;
      load_q.die <= head.die;
      load_q.page_type <= head.page_type;
      load_q.seed <= head.seed;
      load_q.codeword <= head.codeword;
    end
  end

  assign load_valid_o = load_valid_q;
  assign load_o = load_q;

  // Load completion
  logic               done_accept;
  cl_bank_t           done_bank;
  logic               done_erased;
  logic               done_failed;
  logic               done_dropped;
  bank_set_t          drop_set;
  logic               evt_push_ready;
  logic               log_push_ready;
  cl_dmem_evt_t       evt_push_data;
  cl_log_t            log_push_data;
  logic         [1:0] evt_count;
  logic         [1:0] unused_log_count;

  assign done_bank = load_done_i.bank;
  assign load_done_ready_o = evt_push_ready && log_push_ready;
  assign done_accept = load_done_valid_i && load_done_ready_o;
  assign done_erased = erased_check_q[done_bank]
                    && (32'(load_done_i.zero_count) < 32'(cfg_i.erased_threshold));
  assign done_failed = load_done_i.error || load_done_i.mem_error || done_erased;
  assign done_dropped = aborting && (ctx_q[done_bank].owner == abort_owner);
  assign done_ok_set = (done_accept && !done_failed && !done_dropped) ? bank_set_t'(1) << done_bank
                                                                       : '0;
  assign done_fail_set = (done_accept && (done_failed || done_dropped)) ? bank_set_t'(1) << done_bank
                                                                         : '0;

  always_comb begin
    evt_push_data.owner = ctx_q[done_bank].owner;
    if (load_done_i.error) begin
      evt_push_data.kind = CL_DMEM_EVT_LOAD_ERROR;
    end else if (load_done_i.mem_error) begin
      evt_push_data.kind = CL_DMEM_EVT_MEMORY;
    end else begin
      evt_push_data.kind = CL_DMEM_EVT_ERASED;
    end
    evt_push_data.mem = CL_MEM_SOFT;
    evt_push_data.zero_count = load_done_i.zero_count;

    log_push_data.code = load_done_i.error ? CL_LOG_AXI_READ : CL_LOG_ERASED;
    log_push_data.job = ctx_q[done_bank].owner.job;
    log_push_data.gen = ctx_q[done_bank].owner.gen;
    log_push_data.info = load_done_i.error ? InfoBits'(done_bank)
                                           : InfoBits'(load_done_i.zero_count);
  end

  cl_fifo #(
      .T    (cl_dmem_evt_t),
      .DEPTH(2)
  ) u_evt_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(done_accept && done_failed && !done_dropped),
      .push_ready_o(evt_push_ready),
      .push_data_i (evt_push_data),
      .pop_valid_o (dmem_evt_valid_o),
      .pop_ready_i (dmem_evt_ready_i),
      .pop_data_o  (dmem_evt_o),
      .count_o     (evt_count)
  );

  cl_fifo #(
      .T    (cl_log_t),
      .DEPTH(2)
  ) u_log_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_valid_i(done_accept && done_failed && !load_done_i.mem_error
                  && (!done_dropped || load_done_i.error)),
      .push_ready_o(log_push_ready),
      .push_data_i(log_push_data),
      .pop_valid_o(log_valid_o),
      .pop_ready_i(log_ready_i),
      .pop_data_o(log_o),
      .count_o(unused_log_count)
  );

  // Hand-over to the engines, oldest load first
  logic [Engines-1:0] older_q;
  logic [Engines-1:0] start_index;

  for (genvar e = 0; e < Engines; e++) begin : g_start
    logic     [PerEngine-1:0] loaded;
    cl_bank_t                 start_bank;

    assign loaded = loaded_q[e*PerEngine+:PerEngine];
    assign start_index[e] = (&loaded) ? older_q[e] : loaded[1];
    assign start_bank = {engine_t'(e), start_index[e]};

    assign eng_start_valid_o[e] = |loaded;
    assign eng_start_o[e].ctx = ctx_q[start_bank];
    assign eng_start_o[e].bank = start_index[e];
    assign eng_start_o[e].zero_count = zero_count_q[start_bank];

    assign start_set[e*PerEngine+:PerEngine] =
        (eng_start_valid_o[e] && eng_start_ready_i[e]) ? PerEngine'(1) << start_index[e] : '0;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        older_q[e] <= 1'b0;
      end else if ((done_ok_set[e*PerEngine+:PerEngine]) != '0) begin
        older_q[e] <= loaded[!done_bank[0]] ? !done_bank[0] : done_bank[0];
      end
    end

    `CL_ASSERT_STABLE(cl_dmem_dispatch_start_stable, eng_start_valid_o[e], eng_start_ready_i[e],
                      eng_start_o[e])
  end

  // Release from cl_post
  assign release_set = bank_release_valid_i ? bank_set_t'(1) << bank_release_i : '0;

  // Banks of the aborted job, and those shown to an engine now
  bank_set_t               job_set;
  bank_set_t               shown_set;
  logic      [Engines-1:0] engine_wait_q;
  logic      [        1:0] evt_left_q;
  logic                    abort_done;
  logic                    abort_ack_q;

  always_comb begin
    for (int unsigned b = 0; b < Banks; b++) begin
      job_set[b] = aborting && (ctx_q[b].owner == abort_owner);
    end
    for (int unsigned e = 0; e < Engines; e++) begin
      shown_set[e*PerEngine+:PerEngine] = eng_start_valid_o[e] ? PerEngine'(1) << start_index[e]
                                                                : '0;
    end
  end

  assign drop_set = loaded_q & job_set & ~shown_set;

  // Both engines are asked at once, and an engine is asked again when it
  // takes a bank of the job later, which only a bank shown before the abort
  // can be. The acknowledge waits until every bank of the job is free, so a
  // codeword that was already in its output pass has left cl_post too. The
  // queued event count is taken when the abort comes, so the job's earlier
  // events have left before the acknowledge.
  logic [Engines-1:0] engine_again_q;
  logic [Engines-1:0] engine_took;

  always_comb begin
    for (int unsigned e = 0; e < Engines; e++) begin
      engine_took[e] = (start_set[e*PerEngine+:PerEngine] & job_set[e*PerEngine+:PerEngine]) != '0;
    end
  end

  assign abort_done = abort_active_q && (engine_wait_q == '0) && (engine_again_q == '0)
      && ((~free_q & job_set) == '0) && (evt_left_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_active_q <= 1'b0;
      abort_owner_q <= '0;
      engine_wait_q <= '0;
      engine_again_q <= '0;
      evt_left_q <= '0;
      abort_ack_q <= 1'b0;
    end else begin
      abort_ack_q <= abort_done;
      if (abort_i.valid) begin
        abort_active_q <= 1'b1;
        abort_owner_q <= abort_i.owner;
        engine_wait_q <= '1;
        engine_again_q <= engine_took;
        evt_left_q <= evt_count + 2'(done_accept && done_failed && !done_dropped)
            - 2'(dmem_evt_valid_o && dmem_evt_ready_i);
      end else if (abort_active_q) begin
        if (abort_done) abort_active_q <= 1'b0;
        for (int unsigned e = 0; e < Engines; e++) begin
          if (engine_wait_q[e]) begin
            if (eng_abort_ack_i[e]) begin
              engine_wait_q[e]  <= engine_again_q[e] || engine_took[e];
              engine_again_q[e] <= 1'b0;
            end else if (engine_took[e]) begin
              engine_again_q[e] <= 1'b1;
            end
          end else if (engine_again_q[e] || engine_took[e]) begin
            engine_wait_q[e]  <= 1'b1;
            engine_again_q[e] <= 1'b0;
          end
        end
        if (dmem_evt_valid_o && dmem_evt_ready_i && (evt_left_q != '0)) begin
          evt_left_q <= evt_left_q - 1'b1;
        end
      end
    end
  end

  assign eng_abort_valid_o = engine_wait_q;
  assign eng_abort_owner_o = abort_owner_q;
  assign abort_ack_o = abort_ack_q;

  // State update
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= '1;
      loading_q <= '0;
      loaded_q <= '0;
      decoding_q <= '0;
    end else begin
      free_q <= (free_q & ~alloc_set) | done_fail_set | release_set | drop_set;
      loading_q <= (loading_q | alloc_set) & ~(done_ok_set | done_fail_set);
      loaded_q <= (loaded_q | done_ok_set) & ~(start_set | drop_set);
      decoding_q <= (decoding_q | start_set) & ~release_set;
    end
  end

  // Only a buffer load can find an erased page, since a slot holds soft planes
  always_ff @(posedge clk_i) begin
    if (allocate) begin
      ctx_q[alloc_bank] <= head.ctx;
      erased_check_q[alloc_bank] <= head.erased_check && (head.src == CL_SRC_BUFFER);
    end
    if (done_accept) begin
      zero_count_q[done_bank] <= load_done_i.zero_count;
    end
  end

  assign bank_loading_o  = loading_q;
  assign bank_decoding_o = decoding_q;

  // Only the erased threshold is used here
  logic unused_cfg;
  assign unused_cfg = ^cfg_i;

  function automatic logic owner_held(cl_jobref_t owner);
    logic held = 1'b0;
    for (int unsigned b = 0; b < Banks; b++) begin
      held |= !free_q[b] && (ctx_q[b].owner == owner);
    end
    return held;
  endfunction

  `CL_ASSERT_INIT(cl_dmem_dispatch_engines, (Engines >= 2) && ((Engines & (Engines - 1)) == 0))
  `CL_ASSERT_INIT(cl_dmem_dispatch_pair, PerEngine == 2)
  `CL_ASSERT_STABLE(cl_dmem_dispatch_load_stable, load_valid_o, load_ready_i, load_o)
  for (genvar b = 0; b < Banks; b++) begin : g_bank_assert
    `CL_ASSERT(cl_dmem_dispatch_one_state, $onehot(
               {free_q[b], loading_q[b], loaded_q[b], decoding_q[b]}))
  end
  `CL_ASSERT(cl_dmem_dispatch_alloc_free, (alloc_set & ~free_q) == '0)
  // Only XOR members of one job decode side by side
  `CL_ASSERT(cl_dmem_dispatch_alloc_owner, (allocate && !head.ctx.xor_member) |-> !owner_held(
                                           head.ctx.owner))
  `CL_ASSERT(cl_dmem_dispatch_done_loading, load_done_valid_i |-> loading_q[done_bank])
  `CL_ASSERT(cl_dmem_dispatch_start_loaded, (start_set & ~loaded_q) == '0)
  `CL_ASSERT(cl_dmem_dispatch_release_decoding, bank_release_valid_i |-> decoding_q[bank_release_i])
  `CL_ASSERT(cl_dmem_dispatch_load_loading, load_valid_o |-> loading_q[load_o.bank])
  `CL_ASSERT(cl_dmem_dispatch_soft_first, (soft_live && allocate) |-> (head.src == CL_SRC_SLOT))

  // Abort
  `CL_ASSERT_KNOWN(cl_dmem_dispatch_abort_known, {abort_i.valid, abort_ack_o, eng_abort_ack_i})
  `CL_ASSERT(cl_dmem_dispatch_abort_one_at_a_time, abort_i.valid |-> !abort_active_q)
  `CL_ASSERT(cl_dmem_dispatch_abort_ack_once, abort_ack_o |-> !abort_active_q)
  `CL_ASSERT(cl_dmem_dispatch_abort_no_allocate,
             allocate |-> !(aborting && (head.ctx.owner == abort_owner)))
  `CL_ASSERT(
      cl_dmem_dispatch_abort_no_event,
      dmem_evt_valid_o |-> !(abort_active_q && (evt_left_q == '0) && (dmem_evt_o.owner == abort_owner_q)))
  `CL_ASSERT(cl_dmem_dispatch_drop_shown, (drop_set & shown_set) == '0)

`ifndef CL_NO_ASSERT
  // A bank of the job reaches an engine during the abort only when it was
  // already shown to it when the abort came
  bank_set_t shown_at_abort_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shown_at_abort_q <= '0;
    end else if (abort_i.valid) begin
      shown_at_abort_q <= shown_set & loaded_q & job_set;
    end
  end

  `CL_ASSERT(cl_dmem_dispatch_abort_no_start,
             abort_active_q |-> ((start_set & job_set & ~shown_at_abort_q) == '0))
`endif
  `CL_ASSERT(cl_dmem_dispatch_abort_no_load, abort_active_q |-> ((done_ok_set & job_set) == '0))

endmodule
