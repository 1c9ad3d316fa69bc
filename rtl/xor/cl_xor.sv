// XOR rebuild engine. cl_sched starts a stripe on one of two accumulators,
// and we read its member list and return one MEMBER event per record while
// cl_post streams the decoded members into the accumulator. REBUILD checks
// the whole accumulator for double-bit errors and then sends it, with K added
// for an even member count, to cl_post as a decode result of its own.
// A double-bit error in the accumulator gives one MEMORY event and silences
// the job, unless the stream pass is the first to find it, in which case the
// column goes out with rebuild_error_o and cl_post answers MEMORY. An abort
// frees the job's accumulator and drains its list reads. Commands wait in a
// one-entry holding register, so xor_cmd_ready_o comes from registers only,
// and the list reader takes every list beat as it comes.
`include "cl_assert.svh"

module cl_xor
  import cl_pkg::*, cl_code_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Commands and events to cl_sched
    input  logic        xor_cmd_valid_i,
    output logic        xor_cmd_ready_o,
    input  cl_xor_cmd_t xor_cmd_i,
    output logic        xor_evt_valid_o,
    input  logic        xor_evt_ready_i,
    output cl_xor_evt_t xor_evt_o,

    // Member columns from cl_post
    input  logic         xor_beat_valid_i,
    output logic         xor_beat_ready_o,
    input  cl_xor_beat_t xor_beat_i,

    // Rebuilt codeword to cl_post
    output logic         rebuild_valid_o,
    input  logic         rebuild_ready_i,
    output cl_dec_head_t rebuild_head_o,
    output cl_dec_beat_t rebuild_beat_o,
    output logic         rebuild_error_o,

    // Stripe list reads
    output logic        rd_req_valid_o,
    input  logic        rd_req_ready_i,
    output cl_axi_req_t rd_req_o,
    input  logic        rd_data_valid_i,
    output logic        rd_data_ready_o,
    input  cl_beat_t    rd_data_i,
    input  logic        rd_data_last_i,
    input  logic        rd_data_error_i,

    // Abort
    input  cl_abort_t abort_i,
    output logic      abort_ack_o,

    // Memory protection
    input  cl_inject_t     inject_i,
    output logic           inject_done_o,
    output cl_mem_events_t mem_corrected_o,
    output cl_mem_events_t mem_uncorrected_o
);

  localparam int unsigned Accs = 2;
  localparam int unsigned AccBits = 1;
  localparam int unsigned InDepth = 2;
  localparam int unsigned InCountBits = $clog2(InDepth + 1);
  localparam cl_column_t LastColumn = cl_column_t'(CL_COLUMNS - 1);

  typedef logic [AccBits-1:0] acc_t;

  // Member column in the input queue, with the accumulator its job held
  // when it arrived
  typedef struct packed {
    logic         counted;
    acc_t         acc;
    cl_xor_beat_t beat;
  } in_beat_t;

  // COLLECT: list read and member columns. WAIT: REBUILD taken, waiting for
  // the pass unit and the last member writes. CHECK and STREAM: the two
  // rebuild passes. REPORT: a MEMORY event to send before the accumulator
  // is freed.
  typedef enum logic [2:0] {
    ACC_FREE    = 3'd0,
    ACC_COLLECT = 3'd1,
    ACC_WAIT    = 3'd2,
    ACC_CHECK   = 3'd3,
    ACC_STREAM  = 3'd4,
    ACC_REPORT  = 3'd5
  } acc_state_e;

  // Accumulator table
  acc_state_e  [       Accs-1:0]                       state_q;
  acc_state_e  [       Accs-1:0]                       state_d;
  cl_jobref_t  [       Accs-1:0]                       owner_q;
  logic        [       Accs-1:0][CL_AXI_ADDR_BITS-1:0] out_addr_q;
  logic        [       Accs-1:0]                       even_q;
  logic        [       Accs-1:0]                       failed_q;
  logic        [       Accs-1:0]                       failed_d;
  logic        [       Accs-1:0]                       memory_q;
  logic        [       Accs-1:0]                       memory_d;
  logic        [       Accs-1:0]                       streaming_q;
  logic        [       Accs-1:0]                       held;
  logic        [       Accs-1:0]                       quiet;

  // Commands
  logic                                                cmd_load;
  logic                                                cmd_load_stale;
  logic                                                cmd_wait_stale_q;
  logic                                                cmd_held_q;
  logic                                                cmd_stale_q;
  cl_xor_cmd_t                                         cmd_q;
  logic                                                cmd_take;
  logic                                                cmd_stale;
  logic                                                cmd_live;
  logic        [       Accs-1:0]                       cmd_match;
  logic                                                start_room;
  acc_t                                                start_acc;
  logic                                                start;
  logic                                                aborted_valid_q;
  cl_jobref_t                                          aborted_owner_q;

  // Abort
  logic        [       Accs-1:0]                       abort_match;
  logic                                                abort_pending_q;
  cl_jobref_t                                          abort_owner_q;
  logic                                                abort_held_q;
  acc_t                                                abort_acc_q;

  // Members
  logic        [       Accs-1:0]                       push_match;
  in_beat_t                                            in_push;
  in_beat_t                                            in_head;
  logic                                                in_valid;
  logic                                                in_pop;
  logic                                                in_ready;
  logic        [       Accs-1:0][     InCountBits-1:0] in_count_q;
  logic        [InCountBits-1:0]                       unused_in_count;
  acc_t                                                beat_acc;
  logic                                                beat_live;
  logic                                                acc_beat_ready;
  logic        [       Accs-1:0]                       rmw_busy;
  logic                                                rmw_error;
  acc_t                                                rmw_error_acc;

  // Passes
  logic                                                pass_start;
  acc_t                                                pass_start_acc;
  logic                                                pass_start_stream;
  logic                                                pass_cancel;
  logic                                                pass_busy;
  logic                                                pass_done;
  logic                                                pass_error;
  acc_t                                                pass_acc_q;
  logic                                                pass_stream_q;
  logic        [       Accs-1:0]                       stream_due;
  logic        [       Accs-1:0]                       check_due;
  logic                                                out_valid;
  cl_column_t                                          out_column;
  logic                                                out_last;
  logic                                                out_error;
  logic        [       CL_Z-1:0]                       out_data;

  // List reader and events
  logic        [       Accs-1:0]                       list_stop;
  logic        [       Accs-1:0]                       list_idle;
  logic                                                list_evt_valid;
  logic                                                list_evt_ready;
  acc_t                                                list_evt_acc;
  cl_xor_evt_t                                         list_evt;
  logic                                                list_evt_keep;
  logic        [       Accs-1:0]                       list_free;
  logic        [       Accs-1:0]                       member_end;
  logic        [       Accs-1:0]                       list_beyond_lane;
  logic        [       Accs-1:0]                       memory_ready;
  logic                                                evt_valid_q;
  cl_xor_evt_t                                         evt_q;
  logic                                                evt_load;
  logic                                                memory_send;
  acc_t                                                memory_acc;
  logic                                                corrected;
  logic                                                uncorrected;
  logic                                                inject_armed;
  logic        [       Accs-1:0]                       clear;

  for (genvar a = 0; a < Accs; a++) begin : g_match
    assign held[a] = (state_q[a] != ACC_FREE);
    assign cmd_match[a] = held[a] && (owner_q[a] == cmd_q.owner);
    assign abort_match[a] = abort_i.valid && held[a] && (owner_q[a] == abort_i.owner);
    assign push_match[a] = held[a] && (owner_q[a] == xor_beat_i.owner);
    assign quiet[a] = !held[a] && !rmw_busy[a] && list_idle[a] && (in_count_q[a] == '0)
        && !(pass_busy && (pass_acc_q == acc_t'(a)));
  end

  // Command holding register, ready while empty or being taken. A START that
  // waits there for a quiet accumulator holds back the commands behind it.
  assign xor_cmd_ready_o = !cmd_held_q || cmd_take;
  assign cmd_load = xor_cmd_valid_i && xor_cmd_ready_o;

  // A command of an aborted job is marked stale on its way in: one on the
  // channel in the abort cycle, the first one after the abort, or one seen
  // there since. The last case is needed because a command can wait on the
  // channel behind a held START past the acknowledge, and a later abort
  // replaces aborted_owner_q.
  assign cmd_load_stale = cmd_wait_stale_q
      || (aborted_valid_q && (xor_cmd_i.owner == aborted_owner_q))
      || (abort_i.valid && (xor_cmd_i.owner == abort_i.owner));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aborted_valid_q  <= 1'b0;
      aborted_owner_q  <= '0;
      cmd_wait_stale_q <= 1'b0;
    end else begin
      if (abort_i.valid) begin
        aborted_valid_q <= 1'b1;
        aborted_owner_q <= abort_i.owner;
      end else if (cmd_load) begin
        aborted_valid_q <= 1'b0;
      end
      cmd_wait_stale_q <= xor_cmd_valid_i && !cmd_load && cmd_load_stale;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_held_q  <= 1'b0;
      cmd_stale_q <= 1'b0;
    end else if (cmd_load) begin
      cmd_held_q  <= 1'b1;
      cmd_stale_q <= cmd_load_stale;
    end else begin
      if (cmd_take) cmd_held_q <= 1'b0;
      if (cmd_held_q && abort_i.valid && (cmd_q.owner == abort_i.owner)) cmd_stale_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmd_load) cmd_q <= xor_cmd_i;
  end

  // Held commands. START leaves for a quiet accumulator. A stale command,
  // or one whose job is aborted in this cycle, leaves at once and is
  // dropped, so an aborted job can never take an accumulator.
  assign start_room = |quiet;
  assign start_acc = quiet[0] ? acc_t'(0) : acc_t'(1);
  assign cmd_take = cmd_held_q && ((cmd_q.kind != CL_XOR_START) || start_room || cmd_stale_q);
  assign cmd_stale = cmd_stale_q || (abort_i.valid && (cmd_q.owner == abort_i.owner));
  assign cmd_live = cmd_take && !cmd_stale;
  assign start = cmd_live && (cmd_q.kind == CL_XOR_START);

  // Rebuild passes: a due stream goes first, then a check whose member
  // writes have all landed, accumulator 0 ahead of accumulator 1
  for (genvar a = 0; a < Accs; a++) begin : g_due
    assign stream_due[a] = (state_q[a] == ACC_STREAM) && !streaming_q[a];
    assign check_due[a] = (state_q[a] == ACC_WAIT) && (in_count_q[a] == '0) && !rmw_busy[a]
        && !failed_q[a];
  end

  always_comb begin
    pass_start = 1'b0;
    pass_start_acc = '0;
    pass_start_stream = 1'b0;
    if (!pass_busy) begin
      if (stream_due != '0) begin
        pass_start = 1'b1;
        pass_start_acc = stream_due[0] ? acc_t'(0) : acc_t'(1);
        pass_start_stream = 1'b1;
      end else if (check_due != '0) begin
        pass_start = 1'b1;
        pass_start_acc = check_due[0] ? acc_t'(0) : acc_t'(1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_acc_q <= '0;
      pass_stream_q <= 1'b0;
    end else if (pass_start) begin
      pass_acc_q <= pass_start_acc;
      pass_stream_q <= pass_start_stream;
    end
  end

  // A check pass stops when its accumulator was released or aborted; a
  // stream pass always runs to its last column
  assign pass_cancel = pass_busy && !pass_stream_q && (state_q[pass_acc_q] != ACC_CHECK);

  // Events: MEMORY first, then the list reader's events of live lists. A
  // MEMORY event waits like a record while the other lane has more members
  // out than it holds, so it never queues behind a record that waits for
  // the sense port.
  for (genvar a = 0; a < Accs; a++) begin : g_memory_ready
    assign memory_ready[a] = memory_q[a] && !list_beyond_lane[Accs-1-a];
  end

  assign evt_load = !evt_valid_q || xor_evt_ready_i;
  assign memory_send = evt_load && (memory_ready != '0);
  assign memory_acc = memory_ready[0] ? acc_t'(0) : acc_t'(1);
  assign list_evt_keep = held[list_evt_acc] && !failed_q[list_evt_acc];
  assign list_evt_ready = !list_evt_keep || (evt_load && (memory_ready == '0));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_valid_q <= 1'b0;
      evt_q <= '0;
    end else if (evt_load) begin
      evt_valid_q <= 1'b0;
      if (memory_send) begin
        evt_valid_q <= 1'b1;
        evt_q <= '0;
        evt_q.kind <= CL_XOR_EVT_MEMORY;
        evt_q.owner <= owner_q[memory_acc];
      end else if (list_evt_valid && list_evt_keep) begin
        evt_valid_q <= 1'b1;
        evt_q <= list_evt;
        evt_q.owner <= owner_q[list_evt_acc];
      end
    end
  end

  assign xor_evt_valid_o = evt_valid_q;
  assign xor_evt_o = evt_q;

  // Accumulator table
  always_comb begin
    state_d  = state_q;
    failed_d = failed_q;
    memory_d = memory_q;
    for (int unsigned a = 0; a < Accs; a++) begin
      // Internal progress
      if (pass_start && (pass_start_acc == acc_t'(a)) && !pass_start_stream) begin
        state_d[a] = ACC_CHECK;
      end
      if (pass_done && (pass_acc_q == acc_t'(a))) begin
        if (pass_stream_q) begin
          state_d[a] = ACC_FREE;
        end else if (pass_error) begin
          state_d[a]  = ACC_REPORT;
          failed_d[a] = 1'b1;
          memory_d[a] = 1'b1;
        end else begin
          state_d[a] = ACC_STREAM;
        end
      end
      if (rmw_error && (rmw_error_acc == acc_t'(a)) && !failed_q[a]
          && ((state_q[a] == ACC_COLLECT) || (state_q[a] == ACC_WAIT))) begin
        failed_d[a] = 1'b1;
        memory_d[a] = 1'b1;
      end
      if (list_evt_valid && list_evt_ready && list_evt_keep && (list_evt_acc == acc_t'(a))
          && (list_evt.kind == CL_XOR_EVT_LIST_ERROR)) begin
        failed_d[a] = 1'b1;
      end
      if (memory_send && (memory_acc == acc_t'(a))) memory_d[a] = 1'b0;
      if ((state_q[a] == ACC_REPORT) && !memory_q[a]) state_d[a] = ACC_FREE;

      // A rebuild of a failed accumulator is dropped once the last member
      // writes have landed, after its MEMORY event if that is still pending
      if ((state_q[a] == ACC_WAIT) && failed_q[a] && (in_count_q[a] == '0) && !rmw_busy[a]) begin
        state_d[a] = memory_q[a] ? ACC_REPORT : ACC_FREE;
      end

      // Commands
      if (start && (start_acc == acc_t'(a))) begin
        state_d[a]  = ACC_COLLECT;
        failed_d[a] = 1'b0;
        memory_d[a] = 1'b0;
      end
      if (cmd_live && cmd_match[a] && (cmd_q.kind == CL_XOR_REBUILD)
          && (state_q[a] == ACC_COLLECT)) begin
        state_d[a] = ACC_WAIT;
      end
      if (cmd_live && cmd_match[a] && (cmd_q.kind == CL_XOR_RELEASE)
          && (state_q[a] != ACC_STREAM)) begin
        state_d[a] = ACC_FREE;
      end

      // Abort: a stream already on its way to cl_post is finished first
      if (abort_match[a]) begin
        failed_d[a] = 1'b1;
        if (state_q[a] != ACC_STREAM) state_d[a] = ACC_FREE;
      end
      if (state_d[a] == ACC_FREE) memory_d[a] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= {Accs{ACC_FREE}};
      failed_q <= '0;
      memory_q <= '0;
      owner_q <= '0;
      out_addr_q <= '0;
      even_q <= '0;
      streaming_q <= '0;
    end else begin
      state_q  <= state_d;
      failed_q <= failed_d;
      memory_q <= memory_d;
      for (int unsigned a = 0; a < Accs; a++) begin
        if (start && (start_acc == acc_t'(a))) begin
          owner_q[a] <= cmd_q.owner;
          out_addr_q[a] <= cmd_q.out_addr;
        end
        if (cmd_live && cmd_match[a] && (cmd_q.kind == CL_XOR_REBUILD)
            && (state_q[a] == ACC_COLLECT)) begin
          even_q[a] <= cmd_q.even;
        end
        if (pass_start && (pass_start_acc == acc_t'(a)) && pass_start_stream) begin
          streaming_q[a] <= 1'b1;
        end else if (state_q[a] != ACC_STREAM) begin
          streaming_q[a] <= 1'b0;
        end
      end
    end
  end

  // Member columns pass through a two-entry queue, which keeps cl_post's
  // timing apart from the bank arbitration. The last column of a member can
  // still wait there when REBUILD comes, so WAIT takes columns as well, and
  // the rebuild waits until the queue holds none of the accumulator's. Beats
  // of a job without a live accumulator, and the error beat that ends a
  // member, are taken and dropped.
  assign in_push = '{
          counted: |push_match,
          acc: push_match[1] ? acc_t'(1) : acc_t'(0),
          beat: xor_beat_i
      };

  cl_fifo #(
      .T    (in_beat_t),
      .DEPTH(InDepth)
  ) u_in (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(xor_beat_valid_i),
      .push_ready_o(in_ready),
      .push_data_i (in_push),
      .pop_valid_o (in_valid),
      .pop_ready_i (in_pop),
      .pop_data_o  (in_head),
      .count_o     (unused_in_count)
  );

  assign xor_beat_ready_o = in_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_count_q <= '0;
    end else begin
      for (int unsigned a = 0; a < Accs; a++) begin
        in_count_q[a] <= in_count_q[a]
            + InCountBits'(xor_beat_valid_i && in_ready && in_push.counted && (in_push.acc == acc_t'(a)))
            - InCountBits'(in_pop && in_head.counted && (in_head.acc == acc_t'(a)));
      end
    end
  end

  assign beat_acc = in_head.acc;
  assign beat_live = in_head.counted
      && ((state_q[beat_acc] == ACC_COLLECT) || (state_q[beat_acc] == ACC_WAIT))
      && !failed_q[beat_acc] && !in_head.beat.error;
  assign in_pop = in_valid && (!beat_live || acc_beat_ready);

  // Storage
  for (genvar a = 0; a < Accs; a++) begin : g_list_stop
    assign list_stop[a]  = !held[a] || failed_q[a];
    assign list_free[a]  = !held[a];
    assign member_end[a] = xor_beat_valid_i && in_ready && push_match[a] && xor_beat_i.last;
  end

  assign inject_armed = inject_i.armed && (inject_i.mem == CL_MEM_XOR);

  for (genvar a = 0; a < Accs; a++) begin : g_clear
    assign clear[a] = start && (start_acc == acc_t'(a));
  end

  cl_xor_acc u_acc (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear),
      .beat_valid_i   (in_valid && beat_live),
      .beat_ready_o   (acc_beat_ready),
      .beat_acc_i     (beat_acc),
      .beat_column_i  (in_head.beat.column),
      .beat_data_i    (in_head.beat.data),
      .rmw_busy_o     (rmw_busy),
      .rmw_error_o    (rmw_error),
      .rmw_error_acc_o(rmw_error_acc),
      .pass_start_i   (pass_start),
      .pass_acc_i     (pass_start_acc),
      .pass_stream_i  (pass_start_stream),
      .pass_even_i    (even_q[pass_start_acc]),
      .pass_cancel_i  (pass_cancel),
      .pass_busy_o    (pass_busy),
      .pass_done_o    (pass_done),
      .pass_error_o   (pass_error),
      .out_valid_o    (out_valid),
      .out_ready_i    (rebuild_ready_i),
      .out_column_o   (out_column),
      .out_last_o     (out_last),
      .out_error_o    (out_error),
      .out_data_o     (out_data),
      .inject_armed_i (inject_armed),
      .inject_double_i(inject_i.double_bit),
      .inject_done_o  (inject_done_o),
      .corrected_o    (corrected),
      .uncorrected_o  (uncorrected)
  );

  cl_xor_list u_list (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (start),
      .start_acc_i    (start_acc),
      .start_addr_i   (cmd_q.list_addr),
      .start_members_i(cmd_q.members),
      .stop_i         (list_stop),
      .idle_o         (list_idle),
      .free_i         (list_free),
      .member_end_i   (member_end),
      .beyond_lane_o  (list_beyond_lane),
      .rd_req_valid_o (rd_req_valid_o),
      .rd_req_ready_i (rd_req_ready_i),
      .rd_req_o       (rd_req_o),
      .rd_data_valid_i(rd_data_valid_i),
      .rd_data_ready_o(rd_data_ready_o),
      .rd_data_i      (rd_data_i),
      .rd_data_last_i (rd_data_last_i),
      .rd_data_error_i(rd_data_error_i),
      .evt_valid_o    (list_evt_valid),
      .evt_ready_i    (list_evt_ready),
      .evt_acc_o      (list_evt_acc),
      .evt_o          (list_evt)
  );

  // Rebuilt codeword. The head names the accumulator as the memory for a
  // MEMORY answer, and mem_error stays clear because the stream is whole.
  assign rebuild_valid_o = out_valid;
  assign rebuild_error_o = out_error;
  always_comb begin
    rebuild_head_o = '0;
    rebuild_head_o.mem = CL_MEM_XOR;
    rebuild_head_o.ctx.owner = owner_q[pass_acc_q];
    rebuild_head_o.ctx.step = CL_STEP_XOR;
    rebuild_head_o.ctx.out_addr = out_addr_q[pass_acc_q];
    rebuild_head_o.ctx.deliver = 1'b1;
    rebuild_head_o.ctx.xor_member = 1'b0;
    rebuild_head_o.converged = 1'b1;
    rebuild_beat_o = '0;
    rebuild_beat_o.column = out_column;
    rebuild_beat_o.last = out_last;
    rebuild_beat_o.hard = out_data;
    rebuild_beat_o.channel = out_data;
  end

  // Abort: acknowledged once the job's accumulator is quiet and no event of
  // the job waits in the output register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_pending_q <= 1'b0;
      abort_owner_q <= '0;
      abort_held_q <= 1'b0;
      abort_acc_q <= '0;
    end else if (abort_i.valid) begin
      abort_pending_q <= 1'b1;
      abort_owner_q <= abort_i.owner;
      abort_held_q <= |abort_match;
      abort_acc_q <= abort_match[1] ? acc_t'(1) : acc_t'(0);
    end else if (abort_ack_o) begin
      abort_pending_q <= 1'b0;
    end
  end

  assign abort_ack_o = abort_pending_q && (!abort_held_q || quiet[abort_acc_q])
      && !(evt_valid_q && (evt_q.owner == abort_owner_q));

  // Read events
  always_comb begin
    mem_corrected_o = '0;
    mem_uncorrected_o = '0;
    mem_corrected_o[CL_MEM_XOR][0] = corrected;
    mem_uncorrected_o[CL_MEM_XOR][0] = uncorrected;
  end

  logic beat_last_column;
  assign beat_last_column = (xor_beat_i.column == LastColumn);

  logic unused_inject;
  assign unused_inject = ^{inject_i.engine, inject_i.at_iter, inject_i.iter};

  // Checks
`ifndef CL_NO_ASSERT
  cl_column_t [Accs-1:0] next_column_q;
  logic                  last_abort_valid_q;
  cl_jobref_t            last_abort_owner_q;

  // cl_post can still present one beat of a job in the cycle after its abort
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_abort_valid_q <= 1'b0;
      last_abort_owner_q <= '0;
    end else if (abort_i.valid) begin
      last_abort_valid_q <= 1'b1;
      last_abort_owner_q <= abort_i.owner;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_column_q <= '0;
    end else begin
      for (int unsigned a = 0; a < Accs; a++) begin
        if (start && (start_acc == acc_t'(a))) begin
          next_column_q[a] <= '0;
        end else if (in_pop && in_head.counted && (in_head.acc == acc_t'(a))) begin
          next_column_q[a] <= in_head.beat.last ? '0 : in_head.beat.column + 1'b1;
        end
      end
    end
  end

  logic [Accs-1:0] abort_owner_held;

  for (genvar a = 0; a < Accs; a++) begin : g_abort_owner
    assign abort_owner_held[a] = held[a] && (owner_q[a] == abort_owner_q);
  end

  logic beat_checked;
  logic beat_in_order;
  logic beat_owner_known;
  logic beat_before_rebuild;
  logic rebuild_next_column;
  cl_column_t rebuild_column_q;

  assign beat_checked = in_valid && in_head.counted && held[beat_acc];
  assign beat_in_order = (in_head.beat.column == next_column_q[beat_acc]);
  assign beat_owner_known = (owner_q[0] == xor_beat_i.owner) || (owner_q[1] == xor_beat_i.owner)
      || (last_abort_valid_q && (last_abort_owner_q == xor_beat_i.owner));
  assign beat_before_rebuild = (state_q[in_push.acc] == ACC_COLLECT) || failed_q[in_push.acc];
  assign rebuild_next_column = !rebuild_valid_o
      || (rebuild_beat_o.column == rebuild_column_q + 1'b1);

  always_ff @(posedge clk_i) begin
    if (rebuild_valid_o && rebuild_ready_i) rebuild_column_q <= rebuild_beat_o.column;
  end

  `CL_ASSERT(cl_xor_beat_column_order, beat_checked |-> beat_in_order)
  `CL_ASSERT(cl_xor_beat_held, xor_beat_valid_i |-> beat_owner_known)
  `CL_ASSERT(cl_xor_beat_not_after_rebuild,
             (xor_beat_valid_i && in_push.counted) |-> beat_before_rebuild)
  `CL_ASSERT(cl_xor_rebuild_column_order,
             (rebuild_valid_o && rebuild_ready_i && !rebuild_beat_o.last) |=> rebuild_next_column)
  `CL_ASSERT(cl_xor_abort_ack_freed, abort_ack_o |-> (abort_owner_held == '0))
`endif

  `CL_ASSERT_KNOWN(cl_xor_handshakes_known, {xor_cmd_valid_i, xor_evt_ready_i, xor_beat_valid_i,
                                             rebuild_ready_i, abort_i.valid, abort_ack_o})
  `CL_ASSERT_STABLE(cl_xor_cmd_stable, xor_cmd_valid_i, xor_cmd_ready_o, xor_cmd_i)
  `CL_ASSERT_STABLE(cl_xor_cmd_held_stable, cmd_held_q, cmd_take, cmd_q)
  `CL_ASSERT(cl_xor_abort_ack_no_command,
             abort_ack_o |-> !(cmd_held_q && !cmd_stale_q && (cmd_q.owner == abort_owner_q)))
  `CL_ASSERT_STABLE(cl_xor_evt_stable, xor_evt_valid_o, xor_evt_ready_i, xor_evt_o)
  `CL_ASSERT_STABLE(cl_xor_rebuild_stable, rebuild_valid_o, rebuild_ready_i, {
                    rebuild_head_o, rebuild_beat_o, rebuild_error_o})
  `CL_ASSERT(cl_xor_one_holder, (held[0] && held[1]) |-> (owner_q[0] != owner_q[1]))
  `CL_ASSERT(cl_xor_start_new_owner, start |-> (cmd_match == '0))
  `CL_ASSERT(cl_xor_start_members, start |-> (cmd_q.members != '0))
  `CL_ASSERT(cl_xor_error_beat_last, (xor_beat_valid_i && xor_beat_i.error) |-> xor_beat_i.last)
  `CL_ASSERT(cl_xor_beat_last_column,
             (xor_beat_valid_i && !xor_beat_i.error) |-> (xor_beat_i.last == beat_last_column))
  `CL_ASSERT(cl_xor_abort_one_at_a_time, abort_i.valid |-> !abort_pending_q)
  `CL_ASSERT(cl_xor_abort_ack_once, abort_ack_o |=> !abort_ack_o)
  `CL_ASSERT(cl_xor_in_count_range,
             (in_count_q[0] <= InCountBits'(InDepth)) && (in_count_q[1] <= InCountBits'(InDepth)))

endmodule
