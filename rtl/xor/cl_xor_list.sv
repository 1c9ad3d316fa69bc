// Stripe list reader of the XOR rebuild engine. Each accumulator has its own
// list, read as requests of at most 16 records that never cross 4 KB, so a
// request is exactly one AXI burst and a stopped list only waits for the
// bursts already issued. Records come back in request order and turn into one
// MEMBER event each, or one LIST_ERROR at the first error beat. Events wait
// in a two-entry queue, so rd_data_ready_o comes from registers only.
`include "cl_assert.svh"

module cl_xor_list
  import cl_pkg::*;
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
  localparam int unsigned EvtDepth = 2;
  localparam int unsigned EvtCountBits = $clog2(EvtDepth + 1);

  typedef logic [MemberBits-1:0] member_t;
  typedef logic [OutstandingBits-1:0] outstanding_t;
  typedef logic [PageBeatBits:0] beats_t;
  typedef logic [EvtCountBits-1:0] evt_count_t;

  // Queued event with its accumulator
  typedef struct packed {
    logic [AccBits-1:0] acc;
    cl_xor_evt_t        evt;
  } queued_evt_t;

  // List state per accumulator
  logic         [           Accs-1:0]       live_q;
  logic         [           Accs-1:0][31:0] addr_q;
  member_t      [           Accs-1:0]       left_q;
  member_t      [           Accs-1:0]       members_q;
  member_t      [           Accs-1:0]       received_q;
  outstanding_t [           Accs-1:0]       outstanding_q;

  // Request side
  logic                                     pick_valid;
  logic         [        AccBits-1:0]       pick_acc;
  beats_t                                   pick_beats;
  beats_t                                   page_room;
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
  logic         [           Accs-1:0]       ended;
  cl_xor_evt_t                              beat_evt;

  // Event queue
  queued_evt_t                              evt_push;
  queued_evt_t                              evt_head;
  logic                                     evt_room;
  logic                                     evt_pop;
  evt_count_t                               evt_count;
  evt_count_t   [           Accs-1:0]       evt_queued_q;

  // Requests: accumulator 0 first, which is enough for lists this short. A
  // request is held in a register until taken, even when its list stops.
  assign pick_valid = (live_q[0] && !stop_i[0] && (left_q[0] != '0))
      || (live_q[1] && !stop_i[1] && (left_q[1] != '0));
  assign pick_acc = (live_q[0] && !stop_i[0] && (left_q[0] != '0)) ? 1'b0 : 1'b1;

  assign page_room = beats_t'(PageBeats) - beats_t'(addr_q[pick_acc][11:5]);
  always_comb begin
    pick_beats = beats_t'(left_q[pick_acc]);
    if (pick_beats > beats_t'(BurstBeats)) pick_beats = beats_t'(BurstBeats);
    if (pick_beats > page_room) pick_beats = page_room;
  end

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

  // Responses: beats of a stopped list are taken and dropped
  assign beat_live = order_valid && live_q[order_head] && !stop_i[order_head];
  assign beat_event = rd_data_valid_i && beat_live;
  assign rd_data_ready_o = !beat_live || evt_room;
  assign beat_take = rd_data_valid_i && rd_data_ready_o;
  assign burst_end = beat_take && rd_data_last_i;
  assign beat_member = received_q[order_head];
  assign beat_final = (beat_member == members_q[order_head] - 1'b1);

  always_comb begin
    beat_evt = '0;
    beat_evt.kind = rd_data_error_i ? CL_XOR_EVT_LIST_ERROR : CL_XOR_EVT_MEMBER;
    beat_evt.member = beat_member;
    beat_evt.last = beat_final && !rd_data_error_i;
    // Word 0 as descriptor word 1, word 1 as descriptor word 2
    beat_evt.die = rd_data_i[5:0];
    beat_evt.page_type = cl_page_type_e'(rd_data_i[7:6]);
    beat_evt.codeword = rd_data_i[9:8];
    beat_evt.block = rd_data_i[47:32];
    beat_evt.page = rd_data_i[59:48];
  end

  // Event queue. Its ready is the registered room alone, and two entries
  // keep one beat per cycle while events are taken every cycle. An
  // accumulator with a queued event is not idle, so a queued event never
  // meets the next job of its accumulator.
  assign evt_push = '{acc: order_head, evt: beat_evt};

  cl_fifo #(
      .T    (queued_evt_t),
      .DEPTH(EvtDepth)
  ) u_evt (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(beat_event),
      .push_ready_o(evt_room),
      .push_data_i (evt_push),
      .pop_valid_o (evt_valid_o),
      .pop_ready_i (evt_ready_i),
      .pop_data_o  (evt_head),
      .count_o     (evt_count)
  );

  assign evt_pop = evt_valid_o && evt_ready_i;
  assign evt_acc_o = evt_head.acc;
  assign evt_o = evt_head.evt;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_queued_q <= '0;
    end else begin
      for (int unsigned a = 0; a < Accs; a++) begin
        evt_queued_q[a] <= evt_queued_q[a]
            + evt_count_t'(beat_event && evt_room && (order_head == AccBits'(a)))
            - evt_count_t'(evt_pop && (evt_head.acc == AccBits'(a)));
      end
    end
  end

  // List state
  for (genvar a = 0; a < Accs; a++) begin : g_count
    assign issued[a] = load && (pick_acc == AccBits'(a));
    assign ended[a]  = burst_end && (order_head == AccBits'(a));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
      addr_q <= '0;
      left_q <= '0;
      members_q <= '0;
      received_q <= '0;
      outstanding_q <= '0;
    end else begin
      for (int unsigned a = 0; a < Accs; a++) begin
        outstanding_q[a] <= outstanding_q[a] + outstanding_t'(issued[a]) - outstanding_t'(ended[a]);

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
          if (beat_take && beat_live && (order_head == AccBits'(a))) begin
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
    assign idle_o[a] = !live_q[a] && (outstanding_q[a] == '0) && (evt_queued_q[a] == '0);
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
  `CL_ASSERT_STABLE(cl_xor_list_evt_stable, evt_valid_o, evt_ready_i, {evt_acc_o, evt_o})
  `CL_ASSERT(cl_xor_list_evt_queued_count,
             (int'(evt_queued_q[0]) + int'(evt_queued_q[1])) == int'(evt_count))
  `CL_ASSERT(cl_xor_list_evt_not_idle, evt_valid_o |-> !idle_o[evt_acc_o])

endmodule
