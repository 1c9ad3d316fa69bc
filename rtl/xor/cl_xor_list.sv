// Stripe list reader of the XOR rebuild engine. Each accumulator has its own
// list, read as requests of at most 16 records that never cross 4 KB, and its
// own record queue. A request is issued only when its queue has room for
// every record still on its way, so list data is never stalled and a stopped
// list only waits for the bursts already issued. We hold back the records of
// one accumulator while the other has sent more members than the scheduler
// lane can hold, because the lane's next record can then wait for the sense
// port and would block everything behind it.
`include "cl_assert.svh"

module cl_xor_list
  import cl_pkg::*, cl_job_pkg::*;
#(
    localparam int unsigned Accs = 2,
    localparam int unsigned AccBits = 1
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic               start_i,
    input  logic [AccBits-1:0] start_acc_i,
    input  logic [       31:0] start_addr_i,
    input  logic [        4:0] start_members_i,
    input  logic [   Accs-1:0] stop_i,
    output logic [   Accs-1:0] idle_o,

    // Accumulators freed, members ended, and lanes with more members out
    // than they hold
    input  logic [Accs-1:0] free_i,
    input  logic [Accs-1:0] member_end_i,
    output logic [Accs-1:0] beyond_lane_o,

    output logic        rd_req_valid_o,
    input  logic        rd_req_ready_i,
    output cl_axi_req_t rd_req_o,
    input  logic        rd_data_valid_i,
    output logic        rd_data_ready_o,
    input  cl_beat_t    rd_data_i,
    input  logic        rd_data_last_i,
    input  logic        rd_data_error_i,

    output logic                      evt_valid_o,
    input  logic                      evt_ready_i,
    output logic        [AccBits-1:0] evt_acc_o,
    output cl_xor_evt_t               evt_o
);

  localparam int unsigned BurstBeats = 16;
  localparam int unsigned RecordBytes = 32;
  localparam int unsigned PageBeats = 4096 / RecordBytes;
  localparam int unsigned PageBeatBits = $clog2(PageBeats);
  localparam int unsigned MemberBits = 5;
  localparam int unsigned Outstanding = 4;
  localparam int unsigned OutstandingBits = $clog2(Outstanding + 1);
  localparam int unsigned QueueDepth = BurstBeats;
  localparam int unsigned QueueCountBits = $clog2(QueueDepth + 1);

  typedef logic [MemberBits-1:0] member_t;
  typedef logic [PageBeatBits:0] beats_t;
  typedef logic [QueueCountBits-1:0] queue_count_t;

  // Queued record, an event without its owner
  typedef struct packed {
    cl_xor_evt_e   kind;
    member_t       member;
    logic          last;
    cl_die_t       die;
    cl_block_t     block;
    cl_page_t      page;
    cl_page_type_e page_type;
    logic [1:0]    codeword;
  } record_t;

  // List state per accumulator
  logic         [           Accs-1:0]       live_q;
  logic         [           Accs-1:0][31:0] addr_q;
  member_t      [           Accs-1:0]       left_q;
  member_t      [           Accs-1:0]       members_q;
  member_t      [           Accs-1:0]       received_q;
  queue_count_t [           Accs-1:0]       inflight_q;
  member_t      [           Accs-1:0]       pending_q;

  // Request side
  beats_t       [           Accs-1:0]       page_room;
  beats_t       [           Accs-1:0]       want_beats;
  logic         [           Accs-1:0]       can_issue;
  logic                                     pick_valid;
  logic         [        AccBits-1:0]       pick_acc;
  beats_t                                   pick_beats;
  logic                                     load;
  logic                                     req_valid_q;
  cl_axi_req_t                              req_q;
  logic                                     order_push_ready;
  logic         [        AccBits-1:0]       order_head;
  logic                                     order_valid;
  logic         [OutstandingBits-1:0]       unused_order_count;

  // Response side
  logic                                     beat_take;
  logic                                     beat_live;
  logic                                     beat_event;
  logic                                     burst_end;
  member_t                                  beat_member;
  logic                                     beat_final;
  logic         [           Accs-1:0]       issued;
  record_t                                  beat_record;

  // Record queues and the event output
  logic         [           Accs-1:0]       queue_push;
  logic         [           Accs-1:0]       queue_room;
  logic         [           Accs-1:0]       queue_valid;
  logic         [           Accs-1:0]       queue_pop;
  record_t      [           Accs-1:0]       queue_head;
  queue_count_t [           Accs-1:0]       queue_count;
  logic         [           Accs-1:0]       offer;
  logic         [           Accs-1:0]       delivered;
  logic         [        AccBits-1:0]       sel;
  logic         [        AccBits-1:0]       sel_q;
  logic                                     hold_q;
  logic                                     turn_q;
  logic                                     evt_pop;

  // Requests, each for an accumulator whose queue has room for it. A request
  // is held in a register until taken, even when its list stops.
  for (genvar a = 0; a < Accs; a++) begin : g_want
    assign page_room[a] = beats_t'(PageBeats) - beats_t'(addr_q[a][11:5]);

    always_comb begin
      want_beats[a] = beats_t'(left_q[a]);
      if (want_beats[a] > beats_t'(BurstBeats)) want_beats[a] = beats_t'(BurstBeats);
      if (want_beats[a] > page_room[a]) want_beats[a] = page_room[a];
    end

    assign can_issue[a] = live_q[a] && !stop_i[a] && (left_q[a] != '0)
        && ((beats_t'(queue_count[a]) + beats_t'(inflight_q[a]) + want_beats[a])
            <= beats_t'(QueueDepth));
  end

  assign pick_valid = (can_issue != '0);
  assign pick_acc = can_issue[0] ? 1'b0 : 1'b1;
  assign pick_beats = want_beats[pick_acc];

  assign load = pick_valid && order_push_ready && (!req_valid_q || rd_req_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_q <= '0;
    end else if (load) begin
      req_valid_q <= 1'b1;
      req_q <= '{addr: addr_q[pick_acc], beats: CL_AXI_REQ_BEATS_BITS'(pick_beats)};
    end else if (rd_req_ready_i) begin
      req_valid_q <= 1'b0;
    end
  end

  assign rd_req_valid_o = req_valid_q;
  assign rd_req_o = req_q;

  // Accumulator of each request in flight, in issue order
  cl_fifo #(
      .T    (logic [AccBits-1:0]),
      .DEPTH(Outstanding)
  ) u_order (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(load),
      .push_ready_o(order_push_ready),
      .push_data_i (pick_acc),
      .pop_valid_o (order_valid),
      .pop_ready_i (burst_end),
      .pop_data_o  (order_head),
      .count_o     (unused_order_count)
  );

  // Responses. Every beat has its place reserved, so the data channel is
  // never stalled, and beats of a stopped list are taken and dropped.
  assign rd_data_ready_o = 1'b1;
  assign beat_take = rd_data_valid_i;
  assign beat_live = order_valid && live_q[order_head] && !stop_i[order_head];
  assign beat_event = beat_take && beat_live;
  assign burst_end = beat_take && rd_data_last_i;
  assign beat_member = received_q[order_head];
  assign beat_final = (beat_member == members_q[order_head] - 1'b1);

  always_comb begin
    beat_record = '0;
    beat_record.kind = rd_data_error_i ? CL_XOR_EVT_LIST_ERROR : CL_XOR_EVT_MEMBER;
    beat_record.member = beat_member;
    beat_record.last = beat_final && !rd_data_error_i;
    // Word 0 as descriptor word 1, word 1 as descriptor word 2
    beat_record.die = rd_data_i[5:0];
    beat_record.page_type = cl_page_type_e'(rd_data_i[7:6]);
    beat_record.codeword = rd_data_i[9:8];
    beat_record.block = rd_data_i[47:32];
    beat_record.page = rd_data_i[59:48];
  end

  // Record queues
  for (genvar a = 0; a < Accs; a++) begin : g_queue
    assign queue_push[a] = beat_event && (order_head == AccBits'(a));

    cl_fifo #(
        .T    (record_t),
        .DEPTH(QueueDepth)
    ) u_queue (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(queue_push[a]),
        .push_ready_o(queue_room[a]),
        .push_data_i (beat_record),
        .pop_valid_o (queue_valid[a]),
        .pop_ready_i (queue_pop[a]),
        .pop_data_o  (queue_head[a]),
        .count_o     (queue_count[a])
    );
  end

  // Members sent to the scheduler and not yet ended. The count is cleared
  // only when the accumulator is freed, not when our list stops on a list
  // error or an accumulator error. The scheduler's lane learns of that
  // failure only from an event queued behind the members already sent, so
  // until then the lane can still refuse a member record.
  for (genvar a = 0; a < Accs; a++) begin : g_pending
    assign delivered[a] = evt_pop && (sel == AccBits'(a)) && !stop_i[a]
        && (queue_head[a].kind == CL_XOR_EVT_MEMBER);
    assign beyond_lane_o[a] = (pending_q[a] > member_t'(CL_XOR_POSITIONS));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else begin
      for (int unsigned a = 0; a < Accs; a++) begin
        if (free_i[a]) begin
          pending_q[a] <= '0;
        end else begin
          pending_q[a] <= pending_q[a] + member_t'(delivered[a]) - member_t'(member_end_i[a]);
        end
      end
    end
  end

  // Event output. A live list's record is offered only while the other
  // accumulator's members all fit its lane, so no record of ours can queue
  // behind one the scheduler cannot take yet. The choice is held while the
  // event waits. Records of a stopped list leave the queue by themselves.
  for (genvar a = 0; a < Accs; a++) begin : g_offer
    assign offer[a] = queue_valid[a] && !stop_i[a] && !beyond_lane_o[Accs-1-a];
    assign queue_pop[a] = queue_valid[a] && (((sel == AccBits'(a)) && evt_pop)
        || (stop_i[a] && !(evt_valid_o && (sel == AccBits'(a)))));
  end

  always_comb begin
    if (hold_q) begin
      sel = sel_q;
    end else if (offer[turn_q] || !offer[!turn_q]) begin
      sel = turn_q;
    end else begin
      sel = !turn_q;
    end
  end

  assign evt_valid_o = queue_valid[sel] && (hold_q || offer[sel]);
  assign evt_pop = evt_valid_o && evt_ready_i;
  assign evt_acc_o = sel;

  always_comb begin
    evt_o = '0;
    evt_o.kind = queue_head[sel].kind;
    evt_o.member = queue_head[sel].member;
    evt_o.last = queue_head[sel].last;
    evt_o.die = queue_head[sel].die;
    evt_o.block = queue_head[sel].block;
    evt_o.page = queue_head[sel].page;
    evt_o.page_type = queue_head[sel].page_type;
    evt_o.codeword = queue_head[sel].codeword;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= 1'b0;
      sel_q  <= '0;
      turn_q <= 1'b0;
    end else begin
      hold_q <= evt_valid_o && !evt_ready_i;
      sel_q  <= sel;
      if (evt_pop) turn_q <= !sel;
    end
  end

  // List state
  for (genvar a = 0; a < Accs; a++) begin : g_count
    assign issued[a] = load && (pick_acc == AccBits'(a));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
      addr_q <= '0;
      left_q <= '0;
      members_q <= '0;
      received_q <= '0;
      inflight_q <= '0;
    end else begin
      for (int unsigned a = 0; a < Accs; a++) begin
        inflight_q[a] <= inflight_q[a]
            + (issued[a] ? queue_count_t'(pick_beats) : '0)
            - queue_count_t'(beat_take && (order_head == AccBits'(a)));

        if (start_i && (start_acc_i == AccBits'(a))) begin
          live_q[a] <= 1'b1;
          addr_q[a] <= start_addr_i;
          left_q[a] <= start_members_i;
          members_q[a] <= start_members_i;
          received_q[a] <= '0;
        end else if (stop_i[a]) begin
          live_q[a] <= 1'b0;
          left_q[a] <= '0;
        end else begin
          if (issued[a]) begin
            addr_q[a] <= addr_q[a] + 32'({pick_beats, 5'd0});
            left_q[a] <= left_q[a] - member_t'(pick_beats);
          end
          if (queue_push[a]) begin
            received_q[a] <= received_q[a] + 1'b1;
            if (rd_data_error_i || beat_final) begin
              live_q[a] <= 1'b0;
              left_q[a] <= '0;
            end
          end
        end
      end
    end
  end

  for (genvar a = 0; a < Accs; a++) begin : g_idle
    assign idle_o[a] = !live_q[a] && (inflight_q[a] == '0) && (queue_count[a] == '0);
  end

  // Reserved record bits are not checked
  logic unused_record;
  assign unused_record = ^{rd_data_i[CL_AXI_DATA_BITS-1:60], rd_data_i[31:10], unused_order_count};

  `CL_ASSERT_KNOWN(cl_xor_list_handshake_known, {rd_req_valid_o, rd_data_valid_i, evt_valid_o})
  `CL_ASSERT_STABLE(cl_xor_list_req_stable, rd_req_valid_o, rd_req_ready_i, rd_req_o)
  `CL_ASSERT(cl_xor_list_start_aligned, start_i |-> (start_addr_i[4:0] == '0))
  `CL_ASSERT(cl_xor_list_start_members, start_i |-> (start_members_i != '0))
  `CL_ASSERT(cl_xor_list_start_idle, start_i |-> idle_o[start_acc_i])
  `CL_ASSERT(cl_xor_list_burst_size,
             rd_req_valid_o |-> ((rd_req_o.beats != '0) && (int'(rd_req_o.beats) <= BurstBeats)))
  `CL_ASSERT(cl_xor_list_burst_page,
             rd_req_valid_o |-> ((int'(rd_req_o.addr[11:5]) + int'(rd_req_o.beats)) <= PageBeats))
  `CL_ASSERT(cl_xor_list_response_expected, rd_data_valid_i |-> order_valid)
  `CL_ASSERT(cl_xor_list_order_covers_request, rd_req_valid_o |-> order_valid)
  `CL_ASSERT(cl_xor_list_beat_reserved, rd_data_valid_i |-> (inflight_q[order_head] != '0))
  `CL_ASSERT(cl_xor_list_queue_room, (queue_push != '0) |-> ((queue_push & ~queue_room) == '0))
  `CL_ASSERT_STABLE(cl_xor_list_evt_stable, evt_valid_o, evt_ready_i, {evt_acc_o, evt_o})
  `CL_ASSERT(cl_xor_list_evt_not_idle, evt_valid_o |-> !idle_o[evt_acc_o])
  // Lane cap: a live record never leaves while the other lane has more
  // members out than it holds
  `CL_ASSERT(cl_xor_list_lane_cap, (evt_pop && !stop_i[sel]) |-> !beyond_lane_o[Accs-1-sel])

  for (genvar a = 0; a < Accs; a++) begin : g_check
    `CL_ASSERT(cl_xor_list_reserved_range,
               (int'(queue_count[a]) + int'(inflight_q[a])) <= QueueDepth)
    `CL_ASSERT(cl_xor_list_pending_member, member_end_i[a] |-> (pending_q[a] != '0))
  end

  // Only one lane can be past its cap, because a lane's count grows only
  // while the other is within its own
  `CL_ASSERT(cl_xor_list_one_beyond, !(beyond_lane_o[0] && beyond_lane_o[1]))

endmodule
