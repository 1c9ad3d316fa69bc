// Watchdog age of cl_sched_abort at a 3-bit age of 64-cycle units
module fv_sched_age
  import cl_pkg::*;
(
    input logic           clk_i,
    input logic    [23:0] watchdog_i,
    input logic           open_valid_i,
    input cl_job_t        open_job_i,
    input logic           close_valid_i,
    input cl_job_t        close_job_i
);

  localparam int unsigned AgeBits = 3;
  localparam int unsigned UnitBits = 6;
  localparam int unsigned ShadowBits = AgeBits + 1;
  localparam int unsigned OldUnits = 1 << (AgeBits - 1);
  localparam int unsigned MaxLimit = OldUnits - 1;

  logic rst_ni;

  fv_reset u_reset (
      .clk_i    (clk_i),
      .restart_i(1'b0),
      .rst_no   (rst_ni)
  );

  logic                     abort_req_ready;
  logic                     request;
  cl_job_t                  request_job;
  logic                     timeout;
  logic       [CL_JOBS-1:0] open;
  logic                     sent;
  cl_jobref_t               owner;
  cl_abort_t                abort;
  logic                     done_request;
  logic                     open_ok;

  // Jobs open and close at will, and no abort is granted, so a marked job
  // stays marked
  assign open_ok = open_valid_i && !open[open_job_i];

  cl_sched_abort #(
      .AGE_BITS (AgeBits),
      .UNIT_BITS(UnitBits)
  ) u_abort (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .watchdog_i       (watchdog_i),
      .abort_req_valid_i(1'b0),
      .abort_req_ready_o(abort_req_ready),
      .abort_req_tag_i  ('0),
      .fetch_held_i     (1'b0),
      .fetch_tag_i      ('0),
      .fetch_take_i     (1'b0),
      .open_valid_i     (open_ok),
      .open_job_i       (open_job_i),
      .open_tag_i       ('0),
      .close_valid_i    (close_valid_i),
      .close_job_i      (close_job_i),
      .request_o        (request),
      .request_job_o    (request_job),
      .grant_i          (1'b0),
      .timeout_o        (timeout),
      .take_i           (1'b0),
      .take_owner_i     ('0),
      .open_o           (open),
      .drop_i           (1'b0),
      .hold_i           (1'b0),
      .sent_o           (sent),
      .owner_o          (owner),
      .abort_o          (abort),
      .abort_ack_i      ('0),
      .done_request_o   (done_request),
      .done_grant_i     (1'b0)
  );

  // Age of every job in whole units since it opened, held at its maximum
  logic [CL_JOBS-1:0][ShadowBits-1:0] units_q;
  logic                               unit_end;

  assign unit_end = (u_abort.prescale_q == '1);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      units_q <= '0;
    end else begin
      for (int unsigned i = 0; i < CL_JOBS; i++) begin
        if (unit_end && (units_q[i] != '1)) units_q[i] <= units_q[i] + 1'b1;
      end
      if (open_ok) units_q[open_job_i] <= ShadowBits'(unit_end);
    end
  end

  // A checked job is marked exactly when it has run more than the limit
  logic    checked;
  cl_job_t job;
  logic    due;
  logic    marked;
  logic    in_range;

  assign job = u_abort.check_job_q;
  assign checked = u_abort.check_valid_q && open[job];
  assign due = checked && (watchdog_i != '0) && (units_q[job] > ShadowBits'(watchdog_i));
  assign marked = u_abort.expired;
  assign in_range = (watchdog_i <= 24'(MaxLimit));

`ifdef FORMAL
  always_comb begin
    assume (in_range);
    if (rst_ni) begin
      assert (marked == due);
      // Induction strengthening: the scan runs in step with the prescaler,
      // the check stage holds the state of the job it names, each open job's
      // age count trails its shadow, and a job is old once it is at least
      // half the range and its check in this unit has passed
      assert (u_abort.scan_q == cl_job_t'(u_abort.prescale_q));
      if (u_abort.check_valid_q) begin
        assert (job == cl_job_t'(u_abort.scan_q - 1'b1));
        assert (u_abort.check_start_q == u_abort.start_q[job]);
        assert (u_abort.check_old_q == u_abort.old_q[job]);
      end
      for (int unsigned i = 0; i < CL_JOBS; i++) begin
        if (open[i]) begin
          if (units_q[i] < ShadowBits'(1 << AgeBits)) begin
            assert (AgeBits'(u_abort.now_q - u_abort.start_q[i]) == AgeBits'(units_q[i]));
          end
          if (u_abort.old_q[i]) assert (units_q[i] >= ShadowBits'(OldUnits));
          if (units_q[i] > ShadowBits'(OldUnits)) assert (u_abort.old_q[i]);
          if ((units_q[i] == ShadowBits'(OldUnits))
              && (u_abort.prescale_q > UnitBits'((i + 1) % CL_JOBS))) begin
            assert (u_abort.old_q[i]);
          end
        end
      end
    end
  end
`endif

  wire unused_outputs;
  assign unused_outputs = ^{abort_req_ready, request, request_job, timeout, sent, owner, abort,
                            done_request};

endmodule
