// Software aborts by descriptor tag, the job watchdog and the abort handshake
//
// Every open job (allocated, outcome not decided) keeps its tag and the
// watchdog unit of its start in flops. A software abort marks every open job
// with a matching tag as pending, and the watchdog, which checks one job a
// cycle, marks a job that has run past the limit. The age count wraps, so a
// job whose age reaches half its range is flagged old and counts as past any
// limit from then on. Pending jobs enter the event pipeline one at a time.
// Once the step stage takes the abort, we wait until neither the decode nor
// the XOR command register of cl_sched holds a command of the job, send the
// abort to the four units and ask for the completion after all four acks.
// No step waits on the sense channel. A fetched descriptor that waits in
// cl_sched_in's holding register is not open yet, so a software abort of its
// tag is kept with it and marks the job pending as it opens.
`include "cl_assert.svh"

module cl_sched_abort
  import cl_pkg::*;
  import cl_reg_pkg::*;
#(
    parameter int unsigned AGE_BITS  = CL_WATCHDOG_BITS + 1,
    parameter int unsigned UNIT_BITS = 10
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic          [ CL_WATCHDOG_BITS-1:0] watchdog_i,
    input  logic                                  abort_req_valid_i,
    output logic                                  abort_req_ready_o,
    input  logic          [CL_ABORT_TAG_BITS-1:0] abort_req_tag_i,
    input  logic                                  fetch_held_i,
    input  logic          [CL_ABORT_TAG_BITS-1:0] fetch_tag_i,
    input  logic                                  fetch_take_i,
    input  logic                                  open_valid_i,
    input  cl_job_t                               open_job_i,
    input  logic          [CL_ABORT_TAG_BITS-1:0] open_tag_i,
    input  logic                                  close_valid_i,
    input  cl_job_t                               close_job_i,
    output logic                                  request_o,
    output cl_job_t                               request_job_o,
    input  logic                                  grant_i,
    output logic                                  timeout_o,
    input  logic                                  take_i,
    input  cl_jobref_t                            take_owner_i,
    output logic          [          CL_JOBS-1:0] open_o,
    input  logic                                  drop_i,
    input  logic                                  hold_i,
    output logic                                  sent_o,
    output cl_jobref_t                            owner_o,
    output cl_abort_t                             abort_o,
    input  cl_abort_ack_t                         abort_ack_i,
    output logic                                  done_request_o,
    input  logic                                  done_grant_i
);

  typedef enum logic [2:0] {
    AbortIdle,
    AbortDecide,
    AbortHold,
    AbortSent,
    AbortDone
  } abort_state_e;

  typedef logic [AGE_BITS-1:0] unit_t;

  // Open jobs
  logic          [  CL_JOBS-1:0]                        open_q;
  logic          [  CL_JOBS-1:0][CL_ABORT_TAG_BITS-1:0] tag_q;
  unit_t         [  CL_JOBS-1:0]                        start_q;
  logic          [  CL_JOBS-1:0]                        pending_q;
  logic          [  CL_JOBS-1:0]                        timeout_q;
  logic          [  CL_JOBS-1:0]                        tag_match;
  logic          [  CL_JOBS-1:0]                        pending_set;
  logic          [  CL_JOBS-1:0]                        timeout_set;

  // Watchdog time base
  logic          [UNIT_BITS-1:0]                        prescale_q;
  unit_t                                                now_q;
  cl_job_t                                              scan_q;
  logic                                                 check_valid_q;
  cl_job_t                                              check_job_q;
  unit_t                                                check_start_q;
  logic                                                 check_old_q;
  logic          [  CL_JOBS-1:0]                        old_q;
  logic                                                 checked;
  unit_t                                                age;
  logic                                                 expired;

  // Abort in progress
  abort_state_e                                         state_q;
  logic                                                 kind_timeout_q;
  cl_jobref_t                                           owner_q;
  cl_abort_ack_t                                        acks_q;
  logic                                                 up_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      up_q <= 1'b0;
    end else begin
      up_q <= 1'b1;
    end
  end

  assign abort_req_ready_o = up_q;

  always_comb begin
    for (int unsigned i = 0; i < CL_JOBS; i++) begin
      tag_match[i] = open_q[i] && (tag_q[i] == abort_req_tag_i);
    end
  end

  // Fetched jobs not yet open. The held descriptor is picked in one cycle and
  // opens in the next, and a request taken in either cycle must still hit it.
  logic request_taken;
  logic fetch_hit;
  logic open_hit;
  logic fetch_abort_q;
  logic open_abort_q;

  assign request_taken = abort_req_valid_i && abort_req_ready_o;
  assign fetch_hit = request_taken && fetch_held_i && (fetch_tag_i == abort_req_tag_i);
  assign open_hit = request_taken && (open_tag_i == abort_req_tag_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_abort_q <= 1'b0;
      open_abort_q  <= 1'b0;
    end else begin
      fetch_abort_q <= (fetch_abort_q || fetch_hit) && !fetch_take_i;
      open_abort_q  <= (fetch_abort_q || fetch_hit) && fetch_take_i;
    end
  end

  // One job a cycle against the limit, with the start and old flag read a
  // cycle ahead. A job is past the limit once more than the limit of whole
  // units passed.
  assign checked = check_valid_q && open_q[check_job_q];
  assign age = now_q - check_start_q;
  assign expired = checked && (watchdog_i != '0) && (check_old_q || (age > unit_t'(watchdog_i)));

  always_comb begin
    pending_set = '0;
    timeout_set = '0;
    if (request_taken) begin
      pending_set = tag_match & ~pending_q;
    end
    if (open_valid_i && (open_abort_q || open_hit)) begin
      pending_set[open_job_i] = 1'b1;
    end
    if (expired && !pending_q[check_job_q] && !pending_set[check_job_q]) begin
      pending_set[check_job_q] = 1'b1;
      timeout_set[check_job_q] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prescale_q <= '0;
      now_q <= '0;
      scan_q <= '0;
      check_valid_q <= 1'b0;
      check_job_q <= '0;
      check_start_q <= '0;
      check_old_q <= 1'b0;
    end else begin
      prescale_q <= prescale_q + 1'b1;
      if (prescale_q == '1) begin
        now_q <= now_q + 1'b1;
      end
      scan_q <= scan_q + 1'b1;
      check_valid_q <= !(open_valid_i && (open_job_i == scan_q));
      check_job_q <= scan_q;
      check_start_q <= start_q[scan_q];
      check_old_q <= old_q[scan_q];
    end
  end

  // Old jobs. The top bit of the age is set for half the range of the count,
  // and every job is checked at least once a unit, so the flag is set before
  // the count wraps. The limit is below half the range, so an old job is
  // always past it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      old_q <= '0;
    end else begin
      if (checked && age[AGE_BITS-1]) begin
        old_q[check_job_q] <= 1'b1;
      end
      if (open_valid_i) begin
        old_q[open_job_i] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
      pending_q <= '0;
      timeout_q <= '0;
    end else begin
      pending_q <= pending_q | pending_set;
      timeout_q <= (timeout_q & ~pending_set) | timeout_set;
      if (grant_i) begin
        pending_q[request_job_o] <= 1'b0;
      end
      if (open_valid_i) begin
        open_q[open_job_i] <= 1'b1;
      end
      if (close_valid_i) begin
        open_q[close_job_i] <= 1'b0;
        pending_q[close_job_i] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (open_valid_i) begin
      tag_q[open_job_i]   <= open_tag_i;
      start_q[open_job_i] <= now_q;
    end
  end

  // Lowest pending job first
  always_comb begin
    request_job_o = '0;
    for (int i = CL_JOBS - 1; i >= 0; i--) begin
      if (pending_q[i]) request_job_o = cl_job_t'(i);
    end
  end

  assign request_o = (state_q == AbortIdle) && (pending_q != '0);
  assign open_o = open_q;
  assign timeout_o = kind_timeout_q;

  // Abort handshake
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= AbortIdle;
      kind_timeout_q <= 1'b0;
      owner_q <= '0;
      acks_q <= '0;
    end else begin
      unique case (state_q)
        AbortIdle: begin
          if (grant_i) begin
            state_q <= AbortDecide;
            kind_timeout_q <= timeout_q[request_job_o];
          end
        end
        AbortDecide: begin
          if (take_i) begin
            state_q <= AbortHold;
            owner_q <= take_owner_i;
          end else if (drop_i) begin
            state_q <= AbortIdle;
          end
        end
        AbortHold: begin
          if (!hold_i) begin
            state_q <= AbortSent;
            acks_q  <= '0;
          end
        end
        AbortSent: begin
          acks_q <= acks_q | abort_ack_i;
          if ((acks_q | abort_ack_i) == '1) begin
            state_q <= AbortDone;
          end
        end
        AbortDone: begin
          if (done_grant_i) begin
            state_q <= AbortIdle;
          end
        end
        default: state_q <= AbortIdle;
      endcase
    end
  end

  assign sent_o = (state_q == AbortSent) || (state_q == AbortDone);
  assign owner_o = owner_q;
  assign abort_o = '{valid: (state_q == AbortHold) && !hold_i, owner: owner_q};
  assign done_request_o = (state_q == AbortDone);

  `CL_ASSERT(cl_sched_abort_grant_requested, grant_i |-> request_o)
  `CL_ASSERT(cl_sched_abort_take_decide, (take_i || drop_i) |-> (state_q == AbortDecide))
  `CL_ASSERT(cl_sched_abort_decide_once, (state_q == AbortDecide) |=> (state_q != AbortDecide))
  `CL_ASSERT(cl_sched_abort_ack_while_out, (abort_ack_i != '0) |-> (state_q == AbortSent))
  `CL_ASSERT(cl_sched_abort_ack_once, (state_q == AbortSent) |-> ((abort_ack_i & acks_q) == '0))
  `CL_ASSERT(cl_sched_abort_done_granted, done_grant_i |-> (state_q == AbortDone))
  `CL_ASSERT(cl_sched_abort_open_closed, open_valid_i |-> !open_q[open_job_i])
  `CL_ASSERT(cl_sched_abort_pending_open, (pending_q & ~open_q) == '0)
  `CL_ASSERT(cl_sched_abort_fetch_held, fetch_abort_q |-> fetch_held_i)
  `CL_ASSERT(cl_sched_abort_fetch_take_held, fetch_take_i |-> fetch_held_i)
  `CL_ASSERT_KNOWN(cl_sched_abort_valid_known, abort_o.valid)
  `CL_ASSERT(cl_sched_abort_limit_in_range, 32'(watchdog_i) < (32'd1 << (AGE_BITS - 1)))
  `CL_ASSERT_INIT(cl_sched_abort_age_bits, AGE_BITS >= 2)
  `CL_ASSERT_INIT(cl_sched_abort_scan_in_unit, (1 << UNIT_BITS) >= CL_JOBS)

`ifndef CL_NO_ASSERT
  // Shadow of each job's age in units, one bit wider than the age count and
  // held at its maximum, so that it never wraps
  localparam int unsigned ShadowBits = AGE_BITS + 1;

  logic [   CL_JOBS-1:0][ShadowBits-1:0] units_q;
  logic                                  unit_end;
  logic [ShadowBits-1:0]                 limit;
  logic                                  due;

  assign unit_end = (prescale_q == '1);
  assign limit = ShadowBits'(watchdog_i);
  assign due = checked && (watchdog_i != '0) && (units_q[check_job_q] > limit);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      units_q <= '0;
    end else begin
      for (int unsigned i = 0; i < CL_JOBS; i++) begin
        if (unit_end && (units_q[i] != '1)) units_q[i] <= units_q[i] + 1'b1;
      end
      if (open_valid_i) units_q[open_job_i] <= ShadowBits'(unit_end);
    end
  end

  `CL_ASSERT(cl_sched_abort_due_expires, due |-> expired)
  `CL_ASSERT(cl_sched_abort_expires_due, expired |-> due)
`endif

endmodule
