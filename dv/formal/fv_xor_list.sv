// Record order, bursts, lane cap and stops of cl_xor_list
`include "fv_assert.svh"

module fv_xor_list
  import cl_pkg::*, cl_job_pkg::*;
(
    input logic            clk_i,
    input logic            restart_i,
    input logic            start_i,
    input logic            start_acc_i,
    input logic     [31:0] start_addr_i,
    input logic     [ 4:0] start_members_i,
    input logic     [ 1:0] stop_i,
    input logic     [ 1:0] free_i,
    input logic     [ 1:0] member_end_i,
    input logic            req_ready_i,
    input logic            beat_valid_i,
    input cl_beat_t        beat_i,
    input logic            beat_error_i,
    input logic            evt_ready_i,
    input logic            pick_acc_i,
    input logic     [ 4:0] pick_member_i
);

  localparam int unsigned Accs = 2;
  localparam int unsigned BurstBeats = 16;
  localparam int unsigned PageBeats = 4096 / 32;
  localparam int unsigned QueueDepth = 16;
  localparam int unsigned Outstanding = 4;
  localparam int unsigned LanePositions = CL_XOR_POSITIONS;
  localparam int unsigned WaitLimit = QueueDepth + 1;

  typedef logic [4:0] member_t;
  typedef logic [6:0] owed_t;
  typedef logic [4:0] wait_t;

  // Record fields as the stripe list lays them out: word 1 holds the die,
  // page type and codeword, word 2 the block and page
  function automatic cl_xor_evt_t record_of(cl_beat_t beat);
    logic [31:0] word1;
    logic [31:0] word2;
    word1 = beat[31:0];
    word2 = beat[63:32];
    record_of = '0;
    record_of.die = word1[5:0];
    record_of.page_type = cl_page_type_e'(word1[7:6]);
    record_of.codeword = word1[9:8];
    record_of.block = word2[15:0];
    record_of.page = word2[27:16];
  endfunction

  function automatic logic same_record(cl_xor_evt_t left, cl_xor_evt_t right);
    return (left.die == right.die) && (left.page_type == right.page_type)
        && (left.codeword == right.codeword) && (left.block == right.block)
        && (left.page == right.page);
  endfunction

  logic    rst_ni;
  logic    pick_acc_q;
  member_t pick_member_q;

  // A restart resets the block and the checks, with a new pick
  fv_reset u_reset (
      .clk_i    (clk_i),
      .restart_i(restart_i),
      .rst_no   (rst_ni)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pick_acc_q <= pick_acc_i;
      pick_member_q <= pick_member_i;
    end
  end

  logic        [Accs-1:0] idle;
  logic        [Accs-1:0] beyond_lane;
  logic                   req_valid;
  cl_axi_req_t            req;
  logic                   data_ready;
  logic                   evt_valid;
  logic                   evt_acc;
  cl_xor_evt_t            evt;

  // Environment of cl_xor. A list starts only on a free accumulator whose
  // reader is idle. A free accumulator is always stopped, and the stop and
  // the free both stay up until the next start. A failed accumulator is
  // stopped but still held, so members it sent can still end. A member ends
  // only while it is out and its accumulator is held, and the event of a
  // stopped list is always taken. List addresses keep bit 31 at the
  // accumulator and never carry into it, so every request names its list.
  logic        [Accs-1:0] stopped_q;
  logic        [Accs-1:0] freed_q;
  logic        [Accs-1:0] stop;
  logic        [Accs-1:0] free;
  logic                   start;
  logic        [    31:0] start_addr;
  logic        [Accs-1:0] member_end;
  logic                   evt_ready;
  member_t     [Accs-1:0] out_q;

  assign free = freed_q | free_i;
  assign stop = stopped_q | stop_i | free;
  assign start = start_i && free[start_acc_i] && idle[start_acc_i] && (start_members_i != '0)
      && (start_addr_i[30:12] != '1);
  assign start_addr = {start_acc_i, start_addr_i[30:5], 5'd0};
  assign evt_ready = evt_ready_i || stop[evt_acc];

  for (genvar a = 0; a < Accs; a++) begin : g_end
    assign member_end[a] = member_end_i[a] && !free[a] && (out_q[a] != '0);
  end

  // Read subordinate: bursts answered in order, with beats held back at will
  logic       burst_acc_q   [Outstanding];
  logic [4:0] burst_beats_q [Outstanding];
  logic [1:0] burst_head_q;
  logic [2:0] burst_count_q;
  logic [3:0] beat_q;
  logic       accept;
  logic       req_acc;
  logic       beat;
  logic       beat_acc;
  logic       beat_last;

  assign accept = req_valid && req_ready_i;
  assign req_acc = req.addr[31];
  assign beat = beat_valid_i && (burst_count_q != '0);
  assign beat_acc = burst_acc_q[burst_head_q];
  assign beat_last = ((5'(beat_q) + 5'd1) == burst_beats_q[burst_head_q]);

  cl_xor_list u_list (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (start),
      .start_acc_i    (start_acc_i),
      .start_addr_i   (start_addr),
      .start_members_i(start_members_i),
      .stop_i         (stop),
      .idle_o         (idle),
      .free_i         (free),
      .member_end_i   (member_end),
      .beyond_lane_o  (beyond_lane),
      .rd_req_valid_o (req_valid),
      .rd_req_ready_i (req_ready_i),
      .rd_req_o       (req),
      .rd_data_valid_i(beat),
      .rd_data_ready_o(data_ready),
      .rd_data_i      (beat_i),
      .rd_data_last_i (beat_last),
      .rd_data_error_i(beat_error_i),
      .evt_valid_o    (evt_valid),
      .evt_ready_i    (evt_ready),
      .evt_acc_o      (evt_acc),
      .evt_o          (evt)
  );

  // Each list as requested, received and delivered, and the picked record
  // of the picked list with the fields it must carry out
  logic        [Accs-1:0][31:0] base_q;
  member_t     [Accs-1:0]       members_q;
  member_t     [Accs-1:0]       requested_q;
  member_t     [Accs-1:0]       received_q;
  member_t     [Accs-1:0]       delivered_q;
  logic        [Accs-1:0]       error_q;
  logic        [Accs-1:0]       ended_q;
  owed_t       [Accs-1:0]       owed_q;
  wait_t       [Accs-1:0]       wait_q;
  logic                         seen_q;
  cl_xor_evt_t                  seen_record_q;
  logic                         req_wait_q;
  cl_axi_req_t                  req_prev_q;
  logic                         evt_wait_q;
  logic                         evt_acc_prev_q;
  cl_xor_evt_t                  evt_prev_q;
  logic        [Accs-1:0]       pending;
  member_t     [Accs-1:0]       pending_beats;
  logic        [Accs-1:0]       taking;
  logic        [Accs-1:0]       deliver;
  logic        [Accs-1:0]       expect_error;
  logic        [Accs-1:0]       delivered_last;

  for (genvar a = 0; a < Accs; a++) begin : g_list
    assign pending[a] = req_valid && (req_acc == 1'(a));
    assign pending_beats[a] = pending[a] ? member_t'(req.beats) : '0;
    assign taking[a] = !stop[a] && !error_q[a] && (received_q[a] != members_q[a]);
    assign deliver[a] = evt_valid && evt_ready && (evt_acc == 1'(a)) && !stop[a];
    assign expect_error[a] = error_q[a] && ((int'(delivered_q[a]) + 1) == int'(received_q[a]));
    assign delivered_last[a] = (int'(delivered_q[a]) + 1) == int'(members_q[a]);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      stopped_q <= '1;
      freed_q <= '1;
      out_q <= '0;
      burst_head_q <= '0;
      burst_count_q <= '0;
      beat_q <= '0;
      base_q <= '0;
      members_q <= '0;
      requested_q <= '0;
      received_q <= '0;
      delivered_q <= '0;
      error_q <= '0;
      ended_q <= '0;
      owed_q <= '0;
      wait_q <= '0;
      seen_q <= 1'b0;
      seen_record_q <= '0;
      req_wait_q <= 1'b0;
      req_prev_q <= '0;
      evt_wait_q <= 1'b0;
      evt_acc_prev_q <= 1'b0;
      evt_prev_q <= '0;
    end else begin
      if (accept) begin
        burst_acc_q[burst_head_q+2'(burst_count_q)]   <= req_acc;
        burst_beats_q[burst_head_q+2'(burst_count_q)] <= 5'(req.beats);
      end
      burst_count_q <= burst_count_q + 3'(accept) - 3'(beat && beat_last);
      if (beat) begin
        if (beat_last) begin
          burst_head_q <= burst_head_q + 1'b1;
          beat_q <= '0;
        end else begin
          beat_q <= beat_q + 1'b1;
        end
      end

      for (int unsigned a = 0; a < Accs; a++) begin
        owed_q[a] <= owed_q[a] + ((accept && (req_acc == 1'(a))) ? owed_t'(req.beats) : '0)
            - owed_t'(beat && (beat_acc == 1'(a)));
        out_q[a] <= free[a] ? '0 : out_q[a] + member_t'(deliver[a] && (evt.kind == CL_XOR_EVT_MEMBER))
            - member_t'(member_end[a]);
        wait_q[a] <= (stop[a] && (owed_q[a] == '0) && !pending[a] && !idle[a]) ? wait_q[a] + 1'b1 : '0;

        if (start && (start_acc_i == 1'(a))) begin
          stopped_q[a] <= 1'b0;
          freed_q[a] <= 1'b0;
          base_q[a] <= start_addr;
          members_q[a] <= start_members_i;
          requested_q[a] <= '0;
          received_q[a] <= '0;
          delivered_q[a] <= '0;
          error_q[a] <= 1'b0;
          ended_q[a] <= 1'b0;
        end else begin
          stopped_q[a] <= stop[a];
          freed_q[a]   <= free[a];
          if (accept && (req_acc == 1'(a))) requested_q[a] <= requested_q[a] + member_t'(req.beats);
          if (beat && (beat_acc == 1'(a)) && taking[a]) begin
            received_q[a] <= received_q[a] + 1'b1;
            if (beat_error_i) error_q[a] <= 1'b1;
          end
          if (deliver[a]) begin
            delivered_q[a] <= delivered_q[a] + 1'b1;
            if (expect_error[a] || delivered_last[a]) ended_q[a] <= 1'b1;
          end
        end
      end

      if (start && (start_acc_i == pick_acc_q)) begin
        seen_q <= 1'b0;
      end else if (beat && (beat_acc == pick_acc_q) && taking[pick_acc_q]
          && (received_q[pick_acc_q] == pick_member_q)) begin
        seen_q <= 1'b1;
        seen_record_q <= record_of(beat_i);
      end

      req_wait_q <= req_valid && !req_ready_i;
      req_prev_q <= req;
      evt_wait_q <= evt_valid && !evt_ready;
      evt_acc_prev_q <= evt_acc;
      evt_prev_q <= evt;
    end
  end

  // Requests: whole records of the list in address order, at most 16 beats
  // within a 4 KB page, none issued after a stop, and held until taken
  logic req_size;
  logic req_page;
  logic req_in_order;
  logic req_live;
  logic req_kept;
  logic bursts_bounded;
  logic req_new;

  assign req_new = req_valid && !req_wait_q;
  assign req_size = !req_valid || ((req.beats != '0) && (int'(req.beats) <= BurstBeats));
  assign req_page = !req_valid || ((int'(req.addr[11:5]) + int'(req.beats)) <= PageBeats);
  assign req_in_order = !req_valid
      || ((req.addr == base_q[req_acc] + 32'({requested_q[req_acc], 5'd0}))
          && ((int'(requested_q[req_acc]) + int'(req.beats)) <= int'(members_q[req_acc])));
  assign req_live = !req_new || !stopped_q[req_acc];
  assign req_kept = !req_wait_q || (req_valid && (req == req_prev_q));
  assign bursts_bounded = !accept || (burst_count_q < 3'(Outstanding));

  // Events: per list, members 0, 1, 2 and on with last on the final one, or
  // a LIST_ERROR for the first error beat, and nothing after either. The
  // picked record carries its beat's fields. A held event keeps its payload.
  logic [Accs-1:0] evt_open;
  logic [Accs-1:0] evt_kind;
  logic [Accs-1:0] evt_member;
  logic [Accs-1:0] evt_last;
  logic            pick_delivered;
  logic            pick_match;
  logic            evt_kept;

  for (genvar a = 0; a < Accs; a++) begin : g_evt
    assign evt_open[a] = !deliver[a] || (!ended_q[a] && (delivered_q[a] < received_q[a]));
    assign evt_kind[a] = !deliver[a]
        || (evt.kind == (expect_error[a] ? CL_XOR_EVT_LIST_ERROR : CL_XOR_EVT_MEMBER));
    assign evt_member[a] = !deliver[a] || expect_error[a] || (evt.member == delivered_q[a]);
    assign evt_last[a] = !deliver[a] || (evt.last == (!expect_error[a] && delivered_last[a]));
  end

  assign pick_delivered = deliver[pick_acc_q] && (delivered_q[pick_acc_q] == pick_member_q)
      && !expect_error[pick_acc_q];
  assign pick_match = !pick_delivered || (seen_q && same_record(evt, seen_record_q));
  assign evt_kept = !evt_wait_q
      || (evt_valid && (evt_acc == evt_acc_prev_q) && (evt == evt_prev_q));

  // Lanes: beyond_lane_o follows the members delivered and not ended,
  // which a stop keeps and only a free clears. A live record never leaves
  // while the other lane is beyond its positions, and at most one lane is
  // ever beyond.
  logic [Accs-1:0] lane_flag;
  logic [Accs-1:0] lane_free;
  logic [Accs-1:0] lane_cap;
  logic            lane_single;

  for (genvar a = 0; a < Accs; a++) begin : g_lane
    assign lane_flag[a] = (beyond_lane[a] == (out_q[a] > member_t'(LanePositions)));
    assign lane_free[a] = !freed_q[a] || !beyond_lane[a];
    assign lane_cap[a]  = !deliver[a] || (out_q[Accs-1-a] <= member_t'(LanePositions));
  end

  assign lane_single = !(beyond_lane[0] && beyond_lane[1]);

  // Stops and idle: idle only with nothing of the list left, and a stopped
  // list idle within a bound once its bursts have all returned
  logic [Accs-1:0] idle_empty;
  logic [Accs-1:0] idle_in_time;

  for (genvar a = 0; a < Accs; a++) begin : g_idle
    assign idle_empty[a] = !idle[a] || ((owed_q[a] == '0) && !pending[a]
        && (stopped_q[a] || ((delivered_q[a] == received_q[a]) && !taking[a])));
    assign idle_in_time[a] = (wait_q[a] < wait_t'(WaitLimit));
  end

  // The reader's own checks, which CL_NO_ASSERT leaves out of the RTL
  logic            reader_response;
  logic            reader_reserved;
  logic            reader_evt_busy;
  logic [Accs-1:0] reader_room;
  logic [Accs-1:0] reader_range;
  logic [Accs-1:0] reader_member_out;

  assign reader_response = !u_list.rd_data_valid_i
      || (u_list.order_valid && (u_list.inflight_q[u_list.order_head] != '0));
  assign reader_reserved = !u_list.rd_req_valid_o || u_list.order_valid;
  assign reader_evt_busy = !evt_valid || !idle[evt_acc];
  for (genvar a = 0; a < Accs; a++) begin : g_reader
    assign reader_room[a] = !u_list.queue_push[a] || u_list.queue_room[a];
    assign reader_range[a] = (int'(u_list.queue_count[a]) + int'(u_list.inflight_q[a])) <= QueueDepth;
    assign reader_member_out[a] = !member_end[a] || (u_list.pending_q[a] != '0);
  end

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      assert (req_size);
      assert (req_page);
      assert (req_in_order);
      assert (req_live);
      assert (req_kept);
      assert (bursts_bounded);
      assert (data_ready);
      assert (pick_match);
      assert (evt_kept);
      assert (lane_single);
      assert (reader_response);
      assert (reader_reserved);
      assert (reader_evt_busy);
      for (int a = 0; a < Accs; a++) begin
        assert (evt_open[a]);
        assert (evt_kind[a]);
        assert (evt_member[a]);
        assert (evt_last[a]);
        assert (lane_flag[a]);
        assert (lane_free[a]);
        assert (lane_cap[a]);
        assert (idle_empty[a]);
        assert (idle_in_time[a]);
        assert (reader_room[a]);
        assert (reader_range[a]);
        assert (reader_member_out[a]);
      end
    end
  end

  // Induction strengthening: the request register, the order FIFO and both
  // record queues against the lists and bursts counted here, and where the
  // picked record is
  logic [2:0] order_count;

  assign order_count = burst_count_q + 3'(req_valid);

  always_comb begin
    if (rst_ni) begin
      assert (burst_count_q <= 3'(Outstanding));
      assert (u_list.u_order.count_q == order_count);
      assert (order_count <= 3'(Outstanding));
      assert (u_list.u_order.read_ptr_q == burst_head_q);
      assert (u_list.u_order.write_ptr_q == burst_head_q + 2'(order_count));
      for (int k = 0; k < Outstanding; k++) begin
        if (3'(k) < burst_count_q) begin
          assert (u_list.u_order.entries_q[burst_head_q+2'(k)] == burst_acc_q[burst_head_q+2'(k)]);
          assert ((burst_beats_q[burst_head_q+2'(k)] != '0)
              && (burst_beats_q[burst_head_q+2'(k)] <= 5'(BurstBeats)));
        end
      end
      if (req_valid) assert (u_list.u_order.entries_q[burst_head_q+2'(burst_count_q)] == req_acc);
      if (burst_count_q == '0)
        assert (beat_q == '0);
        else assert ((5'(beat_q) + 5'd1) <= burst_beats_q[burst_head_q]);
      assert (u_list.req_valid_q == req_valid);
      if (req_wait_q) assert (req_valid);
      if (u_list.hold_q) assert (u_list.queue_count[u_list.sel_q] != '0);
      assert (u_list.hold_q == evt_wait_q);
      if (evt_wait_q) begin
        assert (u_list.sel_q == evt_acc_prev_q);
        assert (out_q[!evt_acc_prev_q] <= member_t'(LanePositions));
      end
    end
  end

  for (genvar a = 0; a < Accs; a++) begin : g_strengthen
    owed_t         burst_owed;
    member_t       issued;
    member_t       queued;
    logic    [3:0] slot;
    member_t       member;

    always_comb begin
      burst_owed = '0;
      for (int k = 0; k < Outstanding; k++) begin
        if ((3'(k) < burst_count_q) && (burst_acc_q[burst_head_q+2'(k)] == 1'(a))) begin
          burst_owed = burst_owed + owed_t'(burst_beats_q[burst_head_q+2'(k)]);
        end
      end
      if ((burst_count_q != '0) && (beat_acc == 1'(a))) burst_owed = burst_owed - owed_t'(beat_q);
    end

    assign issued = requested_q[a] + pending_beats[a];
    assign queued = received_q[a] - delivered_q[a];

    always_comb begin
      slot   = '0;
      member = '0;
      if (rst_ni) begin
        assert (owed_q[a] == burst_owed);
        assert (u_list.inflight_q[a] == 5'(owed_q[a] + owed_t'(pending_beats[a])));
        assert ((int'(requested_q[a]) + int'(pending_beats[a])) <= int'(members_q[a]));
        assert (u_list.members_q[a] == members_q[a]);
        assert (u_list.received_q[a] == received_q[a]);
        assert (u_list.addr_q[a] == base_q[a] + 32'({issued, 5'd0}));
        assert (u_list.live_q[a] == (!stopped_q[a] && !error_q[a] && (received_q[a] != members_q[a])));
        if (u_list.live_q[a]) begin
          assert (u_list.left_q[a] == members_q[a] - issued);
          assert (int'(received_q[a]) + int'(owed_q[a]) == int'(requested_q[a]));
        end else begin
          assert (u_list.left_q[a] == '0);
          assert (int'(received_q[a]) + int'(owed_q[a]) <= int'(requested_q[a]));
        end
        if (members_q[a] != '0) begin
          assert (base_q[a][31] == 1'(a));
          assert (base_q[a][30:12] != '1);
          assert (base_q[a][4:0] == '0);
        end else begin
          assert (base_q[a] == '0);
          assert ((requested_q[a] == '0) && (owed_q[a] == '0) && !pending[a]);
          assert ((received_q[a] == '0) && (delivered_q[a] == '0) && !error_q[a]);
        end
        assert (u_list.pending_q[a] == out_q[a]);
        if (freed_q[a]) assert (stopped_q[a] && (out_q[a] == '0));
        assert (out_q[a] <= delivered_q[a]);
        assert (ended_q[a] == (((delivered_q[a] == members_q[a]) && (members_q[a] != '0))
            || (error_q[a] && (delivered_q[a] == received_q[a]) && (received_q[a] != '0))));
        assert (delivered_q[a] <= received_q[a]);
        assert (received_q[a] <= members_q[a]);
        if (error_q[a]) assert (received_q[a] != '0);
        if ((1'(a) == pick_acc_q) && seen_q) assert (received_q[a] > pick_member_q);
        if ((1'(a) == pick_acc_q) && (received_q[a] > pick_member_q)) assert (seen_q);

        assert (u_list.g_queue[a].u_queue.write_ptr_q
            == u_list.g_queue[a].u_queue.read_ptr_q + 4'(u_list.g_queue[a].u_queue.count_q));
        if (!stopped_q[a]) begin
          assert (u_list.queue_count[a] == 5'(queued));
          for (int k = 0; k < QueueDepth; k++) begin
            slot   = u_list.g_queue[a].u_queue.read_ptr_q + 4'(k);
            member = delivered_q[a] + member_t'(k);
            if (member_t'(k) < queued) begin
              assert (u_list.g_queue[a].u_queue.entries_q[slot].member == member);
              if (error_q[a] && ((member + 1'b1) == received_q[a])) begin
                assert (u_list.g_queue[a].u_queue.entries_q[slot].kind == CL_XOR_EVT_LIST_ERROR);
                assert (!u_list.g_queue[a].u_queue.entries_q[slot].last);
              end else begin
                assert (u_list.g_queue[a].u_queue.entries_q[slot].kind == CL_XOR_EVT_MEMBER);
                assert (u_list.g_queue[a].u_queue.entries_q[slot].last
                    == ((member + 1'b1) == members_q[a]));
              end
              if ((1'(a) == pick_acc_q) && (member == pick_member_q)) begin
                assert (u_list.g_queue[a].u_queue.entries_q[slot].die == seen_record_q.die);
                assert (u_list.g_queue[a].u_queue.entries_q[slot].page_type == seen_record_q.page_type);
                assert (u_list.g_queue[a].u_queue.entries_q[slot].codeword == seen_record_q.codeword);
                assert (u_list.g_queue[a].u_queue.entries_q[slot].block == seen_record_q.block);
                assert (u_list.g_queue[a].u_queue.entries_q[slot].page == seen_record_q.page);
              end
            end
          end
        end
        if (wait_q[a] != '0) begin
          assert (stopped_q[a] && !u_list.live_q[a]);
          assert ((owed_q[a] == '0) && (u_list.inflight_q[a] == '0));
          assert ((int'(u_list.queue_count[a]) + int'(wait_q[a])) <= QueueDepth);
        end
      end
    end
  end
`else
  `FV_ASSERT(fv_xor_list_req_size, req_size)
  `FV_ASSERT(fv_xor_list_req_page, req_page)
  `FV_ASSERT(fv_xor_list_req_order, req_in_order)
  `FV_ASSERT(fv_xor_list_req_live, req_live)
  `FV_ASSERT(fv_xor_list_req_kept, req_kept)
  `FV_ASSERT(fv_xor_list_bursts, bursts_bounded)
  `FV_ASSERT(fv_xor_list_data_ready, data_ready)
  `FV_ASSERT(fv_xor_list_pick, pick_match)
  `FV_ASSERT(fv_xor_list_evt_kept, evt_kept)
  `FV_ASSERT(fv_xor_list_lane_single, lane_single)
  `FV_ASSERT(fv_xor_list_reader_response, reader_response)
  `FV_ASSERT(fv_xor_list_reader_reserved, reader_reserved)
  `FV_ASSERT(fv_xor_list_reader_evt_busy, reader_evt_busy)
  `FV_ASSERT(fv_xor_list_evt_open, &evt_open)
  `FV_ASSERT(fv_xor_list_evt_kind, &evt_kind)
  `FV_ASSERT(fv_xor_list_evt_member, &evt_member)
  `FV_ASSERT(fv_xor_list_evt_last, &evt_last)
  `FV_ASSERT(fv_xor_list_lane_flag, &lane_flag)
  `FV_ASSERT(fv_xor_list_lane_free, &lane_free)
  `FV_ASSERT(fv_xor_list_lane_cap, &lane_cap)
  `FV_ASSERT(fv_xor_list_idle_empty, &idle_empty)
  `FV_ASSERT(fv_xor_list_idle_in_time, &idle_in_time)
  `FV_ASSERT(fv_xor_list_reader_room, &reader_room)
  `FV_ASSERT(fv_xor_list_reader_range, &reader_range)
  `FV_ASSERT(fv_xor_list_reader_member_out, &reader_member_out)
`endif

endmodule
