// Generations of the job contexts, the job counts and the liveness of events
//
// Every context keeps the generation of its last job and whether it is
// allocated. An event belongs to the live job of its context when its
// generation matches, which we find as the event is picked and register with
// it. A context with an entry in a job queue goes back to the free list only
// once that entry has left, so a dead entry can never meet a later job of its
// context with the same generation, and the soft slot and XOR start queues
// can let a head whose job has ended leave without a slot or lane.
`include "cl_assert.svh"

module cl_sched_gen
  import cl_pkg::*;
  import cl_job_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                step_valid_i,
    input  cl_job_evt_e                         step_kind_i,
    input  logic                                fetch_i,
    input  logic                                alloc_i,
    input  logic                                free_i,
    input  logic                                active_dec_i,
    input  logic                                quarantine_inc_i,
    input  logic                                quarantine_dec_i,
    output logic        [CL_JOB_COUNT_BITS-1:0] active_o,
    output logic        [CL_JOB_COUNT_BITS-1:0] quarantined_o,
    input  cl_jobref_t                          step_owner_i,
    input  logic                                read_i,
    input  cl_jobref_t                          read_owner_i,
    output logic                                live_o,
    input  cl_job_t                             free_job_i,
    output cl_jobref_t                          free_owner_o,
    input  cl_job_t                             abort_job_i,
    output cl_jobref_t                          abort_owner_o,
    input  logic        [          CL_JOBS-1:0] jobs_open_i,
    output logic                                free_push_o,
    input  logic        [        CL_QUEUES-1:0] queue_push_i,
    input  logic        [        CL_QUEUES-1:0] queue_valid_i,
    input  logic        [        CL_QUEUES-1:0] queue_pop_i,
    input  cl_jobref_t  [        CL_QUEUES-1:0] queue_head_i,
    output logic                                soft_head_known_o,
    output logic                                soft_head_waits_o,
    output logic                                xor_head_known_o,
    output logic                                xor_head_waits_o
);

  cl_gen_t [CL_JOBS-1:0] gen_q;
  logic    [CL_JOBS-1:0] allocated_q;
  cl_job_t               step_job;

  assign step_job = step_owner_i.job;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_q <= '0;
      allocated_q <= '0;
    end else begin
      if (alloc_i) begin
        gen_q[step_job] <= step_owner_i.gen;
        allocated_q[step_job] <= 1'b1;
      end
      if (free_i) begin
        allocated_q[step_job] <= 1'b0;
      end
    end
  end

  // Contexts with an entry in a job queue. A job waits for one thing at a
  // time, so it has at most one entry outside the completion queue, and one
  // bit per context covers those queues. The completion queue needs no bit,
  // because a context is freed only once its completion has been written.
  localparam logic [CL_QUEUES-1:0] HeldQueues = ~(CL_QUEUES'(1) << CL_QUEUE_CPL);

  logic [CL_JOBS-1:0] queued_q;
  logic [CL_JOBS-1:0] held_q;
  logic               queued_push;
  logic               leave;
  logic               hold;
  logic               release_context;

  assign queued_push = (queue_push_i & HeldQueues) != '0;

  // Every pop of those queues is the next step event, so the entry is taken
  // off when the step stage sees it rather than on the late pop. That event
  // never frees a context, so a held context has the free list's push to
  // itself as it leaves.
  assign leave = step_valid_i && ((step_kind_i == CL_EVT_ISSUE_DECODE)
      || (step_kind_i == CL_EVT_ISSUE_SENSE) || (step_kind_i == CL_EVT_ISSUE_VALLEY)
      || (step_kind_i == CL_EVT_SOFT_GRANT) || (step_kind_i == CL_EVT_XOR_START));
  assign hold = free_i && queued_q[step_job];
  assign release_context = leave && held_q[step_job];

  // A soft grant pushes the job's sense command as its slot entry leaves
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queued_q <= '0;
      held_q   <= '0;
    end else begin
      if (leave) queued_q[step_job] <= 1'b0;
      if (queued_push) queued_q[step_job] <= 1'b1;
      if (hold) held_q[step_job] <= 1'b1;
      if (release_context) held_q[step_job] <= 1'b0;
    end
  end

  assign free_push_o = (free_i && !queued_q[step_job]) || release_context;

  // Job counts. A job counts as active from its fetch, when DESC_HEAD moves,
  // and a held context counts as quarantined. One step event moves the
  // quarantined count by one at most (a last sense that frees a held context
  // leaves it unchanged), so the late terms only pick the next value.
  logic [CL_JOB_COUNT_BITS-1:0] active_q;
  logic [CL_JOB_COUNT_BITS-1:0] quarantined_q;
  logic                         quarantine_up;
  logic                         quarantine_down;

  assign quarantine_up   = quarantine_inc_i || (hold && !quarantine_dec_i);
  assign quarantine_down = (quarantine_dec_i && !hold) || release_context;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= '0;
      quarantined_q <= '0;
    end else begin
      active_q <= active_q + CL_JOB_COUNT_BITS'(fetch_i) - CL_JOB_COUNT_BITS'(active_dec_i);
      if (quarantine_up) begin
        quarantined_q <= quarantined_q + 1'b1;
      end else if (quarantine_down) begin
        quarantined_q <= quarantined_q - 1'b1;
      end
    end
  end

  assign active_o = active_q;
  assign quarantined_o = quarantined_q;

  assign free_owner_o = '{job: free_job_i, gen: gen_q[free_job_i] + 1'b1};
  assign abort_owner_o = '{job: abort_job_i, gen: gen_q[abort_job_i]};

  // Liveness of the picked event. The generation compare behind a 64-way
  // select is too slow for the step stage, so it is made here, and the
  // allocation or free of the event in the step stage is forwarded.
  logic live_d;
  logic live_q;

  always_comb begin
    live_d = allocated_q[read_owner_i.job] && (gen_q[read_owner_i.job] == read_owner_i.gen);
    if (alloc_i && (step_job == read_owner_i.job)) begin
      live_d = (step_owner_i.gen == read_owner_i.gen);
    end else if (free_i && (step_job == read_owner_i.job)) begin
      live_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else if (read_i) begin
      live_q <= live_d;
    end
  end

  assign live_o = live_q;

  // Queue heads that still wait. The flag of a head is found in the cycle
  // before it is used, because the two 64-way selects behind the queue head
  // are too slow for the event pick. A flag can only go stale from waiting to
  // ended (the job is closed), which merely holds the head one more cycle.
  cl_job_t soft_head_job;
  cl_job_t xor_head_job;
  logic    soft_waits_d;
  logic    xor_waits_d;
  logic    soft_known_q;
  logic    soft_waits_q;
  logic    xor_known_q;
  logic    xor_waits_q;

  assign soft_head_job = queue_head_i[CL_QUEUE_SOFT].job;
  assign xor_head_job = queue_head_i[CL_QUEUE_XOR].job;
  assign soft_waits_d = jobs_open_i[soft_head_job]
      && (gen_q[soft_head_job] == queue_head_i[CL_QUEUE_SOFT].gen);
  assign xor_waits_d = jobs_open_i[xor_head_job]
      && (gen_q[xor_head_job] == queue_head_i[CL_QUEUE_XOR].gen);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      soft_known_q <= 1'b0;
      soft_waits_q <= 1'b0;
      xor_known_q  <= 1'b0;
      xor_waits_q  <= 1'b0;
    end else begin
      soft_known_q <= queue_valid_i[CL_QUEUE_SOFT] && !queue_pop_i[CL_QUEUE_SOFT];
      soft_waits_q <= soft_waits_d;
      xor_known_q  <= queue_valid_i[CL_QUEUE_XOR] && !queue_pop_i[CL_QUEUE_XOR];
      xor_waits_q  <= xor_waits_d;
    end
  end

  assign soft_head_known_o = soft_known_q;
  assign soft_head_waits_o = soft_waits_q;
  assign xor_head_known_o  = xor_known_q;
  assign xor_head_waits_o  = xor_waits_q;

  // verilog_format: off
  `CL_ASSERT(cl_sched_live_forwarded,
             step_valid_i |-> (live_q == (allocated_q[step_job]
                                          && (gen_q[step_job] == step_owner_i.gen))))
  // verilog_format: on
  `CL_ASSERT(cl_sched_alloc_free_context, alloc_i |-> !allocated_q[step_job])
  `CL_ASSERT(cl_sched_free_allocated_context, free_i |-> allocated_q[step_job])
  `CL_ASSERT(cl_sched_job_count_range, (32'(active_q) + 32'(quarantined_q)) <= CL_JOBS)
  `CL_ASSERT(cl_sched_active_no_underflow, active_dec_i |-> (active_q != '0))
  `CL_ASSERT(cl_sched_quarantine_no_underflow, quarantine_dec_i |-> (quarantined_q != '0))
  `CL_ASSERT(cl_sched_gen_soft_known_valid, soft_known_q |-> queue_valid_i[CL_QUEUE_SOFT])
  `CL_ASSERT(cl_sched_gen_xor_known_valid, xor_known_q |-> queue_valid_i[CL_QUEUE_XOR])
  // A registered flag never says ended while the head waits
  `CL_ASSERT(cl_sched_gen_soft_waits_kept, (soft_known_q && soft_waits_d) |-> soft_waits_q)
  `CL_ASSERT(cl_sched_gen_xor_waits_kept, (xor_known_q && xor_waits_d) |-> xor_waits_q)

  // Queued entries keep their context and generation
  `CL_ASSERT(cl_sched_gen_alloc_unqueued, alloc_i |-> !(queued_q[step_job] || held_q[step_job]))
  `CL_ASSERT(cl_sched_gen_one_push, $onehot0(queue_push_i & HeldQueues))
  `CL_ASSERT(cl_sched_gen_one_entry, queued_push |-> (!queued_q[step_job] || leave))
  `CL_ASSERT(cl_sched_gen_leave_queued, leave |-> queued_q[step_job])
  `CL_ASSERT(cl_sched_gen_hold_once, hold |-> !held_q[step_job])
  `CL_ASSERT(cl_sched_gen_release_alone, release_context |-> !free_i)
  `CL_ASSERT(cl_sched_gen_quarantine_one_way, !(quarantine_up && quarantine_down))

  for (genvar q = 0; q < CL_QUEUES; q++) begin : g_queue
    if (HeldQueues[q]) begin : g_held
      `CL_ASSERT(cl_sched_gen_pop_queued, queue_pop_i[q] |-> queued_q[queue_head_i[q].job])
    end
    `CL_ASSERT(cl_sched_gen_head_current,
               queue_valid_i[q] |-> (gen_q[queue_head_i[q].job] == queue_head_i[q].gen))
  end

endmodule
