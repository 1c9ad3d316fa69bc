// Front of the scheduler's event pipeline
//
// Results from the units wait in input buffers of two entries each, closed
// until the cycle after reset, and a new descriptor waits in a holding
// register with the free context it took at the fetch. Every cycle we raise a
// request for each event kind that can go (results, abort steps, soft grants,
// queued commands whose output register is free, lane actions, the held
// descriptor), grant the lowest kind, and register the event and its payload
// into the step stage.
`include "cl_assert.svh"

module cl_sched_in
  import cl_pkg::*;
  import cl_job_pkg::*;
  import cl_reg_pkg::*;
(
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    up_i,
    input  logic                                    sense_done_valid_i,
    output logic                                    sense_done_ready_o,
    input  cl_sense_done_t                          sense_done_i,
    input  logic                                    dmem_evt_valid_i,
    output logic                                    dmem_evt_ready_o,
    input  cl_dmem_evt_t                            dmem_evt_i,
    input  logic                                    post_result_valid_i,
    output logic                                    post_result_ready_o,
    input  cl_post_result_t                         post_result_i,
    input  logic                                    valley_rsp_valid_i,
    output logic                                    valley_rsp_ready_o,
    input  cl_valley_rsp_t                          valley_rsp_i,
    input  logic                                    xor_evt_valid_i,
    output logic                                    xor_evt_ready_o,
    input  cl_xor_evt_t                             xor_evt_i,
    input  logic                                    enable_i,
    input  logic                                    desc_valid_i,
    output logic                                    desc_ready_o,
    input  cl_desc_t                                desc_i,
    input  logic                                    free_valid_i,
    input  cl_jobref_t                              free_owner_i,
    output logic                                    fetch_o,
    output logic                                    held_valid_o,
    output logic            [CL_ABORT_TAG_BITS-1:0] held_tag_o,
    input  logic                                    written_valid_i,
    input  cl_jobref_t                              written_owner_i,
    input  logic                                    abort_done_request_i,
    input  cl_jobref_t                              abort_done_owner_i,
    input  logic                                    abort_request_i,
    input  cl_jobref_t                              abort_owner_i,
    input  logic                                    side_room_i,
    input  logic                                    xor_take_i,
    input  logic            [        CL_QUEUES-1:0] queue_valid_i,
    input  cl_jobref_t      [        CL_QUEUES-1:0] queue_head_i,
    output logic            [        CL_QUEUES-1:0] queue_pop_o,
    input  logic                                    soft_available_i,
    input  logic                                    soft_head_known_i,
    input  logic                                    soft_head_waits_i,
    input  cl_soft_slot_t                           soft_pick_i,
    input  logic                                    lane_request_i,
    input  cl_jobref_t                              lane_owner_i,
    input  logic                                    lane_free_i,
    input  logic                                    xor_head_known_i,
    input  logic                                    xor_head_waits_i,
    input  logic                                    cpl_busy_i,
    input  logic                                    dec_busy_i,
    input  logic                                    valley_busy_i,
    input  logic                                    sense_busy_i,
    input  logic                                    xor_cmd_busy_i,
    output logic            [   CL_EVENT_KINDS-1:0] grant_o,
    output logic                                    read_o,
    output cl_jobref_t                              read_owner_o,
    output logic                                    evt_valid_o,
    output cl_job_evt_t                             evt_o,
    output cl_desc_t                                desc_o,
    output cl_sense_done_t                          sense_o,
    output cl_dmem_evt_t                            dmem_o,
    output cl_post_result_t                         post_o,
    output cl_valley_rsp_t                          valley_o,
    output cl_xor_evt_t                             xor_o,
    output cl_soft_slot_t                           soft_slot_o,
    output logic                                    soft_took_o,
    output cl_xor_evt_t                             xor_head_o,
    output logic                                    sense_room_o,
    output logic                                    dec_room_o,
    output logic                                    cmd_room_o,
    output logic                                    empty_o
);

  localparam int unsigned Depth = 2;
  localparam int unsigned CountBits = $clog2(Depth + 1);

  logic                            sense_in_push_ready;
  logic                            dmem_in_push_ready;
  logic                            post_in_push_ready;
  logic                            valley_in_push_ready;
  logic                            xor_in_push_ready;
  logic            [CountBits-1:0] sense_in_count;
  logic            [CountBits-1:0] dmem_in_count;
  logic            [CountBits-1:0] post_in_count;
  logic            [CountBits-1:0] valley_in_count;
  logic            [CountBits-1:0] xor_in_count;

  logic                            sense_head_valid;
  cl_sense_done_t                  sense_head;
  logic                            dmem_head_valid;
  cl_dmem_evt_t                    dmem_head;
  logic                            post_head_valid;
  cl_post_result_t                 post_head;
  logic                            valley_head_valid;
  cl_valley_rsp_t                  valley_head;
  logic                            xor_head_valid;
  cl_xor_evt_t                     xor_head;

  cl_fifo #(
      .T    (cl_sense_done_t),
      .DEPTH(Depth)
  ) u_sense_in (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(sense_done_valid_i && up_i),
      .push_ready_o(sense_in_push_ready),
      .push_data_i (sense_done_i),
      .pop_valid_o (sense_head_valid),
      .pop_ready_i (grant_o[CL_EVT_SENSE]),
      .pop_data_o  (sense_head),
      .count_o     (sense_in_count)
  );

  cl_fifo #(
      .T    (cl_dmem_evt_t),
      .DEPTH(Depth)
  ) u_dmem_in (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(dmem_evt_valid_i && up_i),
      .push_ready_o(dmem_in_push_ready),
      .push_data_i (dmem_evt_i),
      .pop_valid_o (dmem_head_valid),
      .pop_ready_i (grant_o[CL_EVT_DMEM]),
      .pop_data_o  (dmem_head),
      .count_o     (dmem_in_count)
  );

  cl_fifo #(
      .T    (cl_post_result_t),
      .DEPTH(Depth)
  ) u_post_in (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(post_result_valid_i && up_i),
      .push_ready_o(post_in_push_ready),
      .push_data_i (post_result_i),
      .pop_valid_o (post_head_valid),
      .pop_ready_i (grant_o[CL_EVT_POST]),
      .pop_data_o  (post_head),
      .count_o     (post_in_count)
  );

  cl_fifo #(
      .T    (cl_valley_rsp_t),
      .DEPTH(Depth)
  ) u_valley_in (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(valley_rsp_valid_i && up_i),
      .push_ready_o(valley_in_push_ready),
      .push_data_i (valley_rsp_i),
      .pop_valid_o (valley_head_valid),
      .pop_ready_i (grant_o[CL_EVT_VALLEY]),
      .pop_data_o  (valley_head),
      .count_o     (valley_in_count)
  );

  cl_fifo #(
      .T    (cl_xor_evt_t),
      .DEPTH(Depth)
  ) u_xor_in (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(xor_evt_valid_i && up_i),
      .push_ready_o(xor_in_push_ready),
      .push_data_i (xor_evt_i),
      .pop_valid_o (xor_head_valid),
      .pop_ready_i (grant_o[CL_EVT_XOR]),
      .pop_data_o  (xor_head),
      .count_o     (xor_in_count)
  );

  assign xor_evt_ready_o = xor_in_push_ready && up_i;
  assign sense_done_ready_o = sense_in_push_ready && up_i;
  assign valley_rsp_ready_o = valley_in_push_ready && up_i;
  assign dmem_evt_ready_o = dmem_in_push_ready && up_i;
  assign post_result_ready_o = post_in_push_ready && up_i;


  assign xor_head_o = xor_head;

  // Descriptor holding register
  logic       enable_q;
  logic       held_q;
  cl_desc_t   held_desc_q;
  cl_jobref_t held_owner_q;
  logic       desc_take;

  // The fetch pops the free list, so a held descriptor owns its context. The
  // enable is registered to keep desc_ready_o off every input port.
  assign desc_take = grant_o[CL_EVT_DESC];
  assign desc_ready_o = up_i && enable_q && free_valid_i && (!held_q || desc_take);
  assign fetch_o = desc_valid_i && desc_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
      held_q   <= 1'b0;
    end else begin
      enable_q <= enable_i;
      held_q   <= fetch_o || (held_q && !desc_take);
    end
  end

  always_ff @(posedge clk_i) begin
    if (fetch_o) begin
      held_desc_q  <= desc_i;
      held_owner_q <= free_owner_i;
    end
  end

  assign held_valid_o = held_q;
  assign held_tag_o   = held_desc_q.desc_tag;

  // Requests of the event kinds
  logic                             issue_cpl;
  logic                             issue_decode;
  logic                             issue_sense;
  logic                             issue_valley;
  logic                             xor_evt;
  logic                             xor_start;
  logic                             xor_lane;
  logic        [CL_EVENT_KINDS-1:0] request;
  cl_job_evt_t                      pick;

  assign issue_cpl = evt_valid_o && (evt_o.kind == CL_EVT_ISSUE_CPL);
  // A lane action in the step stage may load the decode or sense register as well
  assign issue_decode = evt_valid_o
      && ((evt_o.kind == CL_EVT_ISSUE_DECODE) || (evt_o.kind == CL_EVT_XOR_LANE));
  assign issue_sense = evt_valid_o
      && ((evt_o.kind == CL_EVT_ISSUE_SENSE) || (evt_o.kind == CL_EVT_XOR_LANE));
  assign issue_valley = evt_valid_o && (evt_o.kind == CL_EVT_ISSUE_VALLEY);
  assign xor_evt = evt_valid_o && (evt_o.kind == CL_EVT_XOR);
  assign xor_start = evt_valid_o && (evt_o.kind == CL_EVT_XOR_START);
  assign xor_lane = evt_valid_o && (evt_o.kind == CL_EVT_XOR_LANE);
  assign sense_room_o = !sense_busy_i && !issue_sense;
  assign dec_room_o = !dec_busy_i && !issue_decode;
  assign cmd_room_o = !xor_cmd_busy_i && !xor_start;

  always_comb begin
    request = '0;
    request[CL_EVT_WRITTEN] = written_valid_i;
    request[CL_EVT_ABORT_DONE] = abort_done_request_i && side_room_i;
    request[CL_EVT_ABORT] = abort_request_i && side_room_i;
    request[CL_EVT_POST] = post_head_valid && side_room_i;
    request[CL_EVT_DMEM] = dmem_head_valid && side_room_i;
    request[CL_EVT_XOR] = xor_head_valid && xor_take_i && side_room_i && !xor_evt;
    request[CL_EVT_VALLEY] = valley_head_valid && side_room_i;
    request[CL_EVT_SENSE] = sense_head_valid && side_room_i;
    request[CL_EVT_SOFT_GRANT] = queue_valid_i[CL_QUEUE_SOFT] && soft_head_known_i
        && (soft_available_i || !soft_head_waits_i);
    request[CL_EVT_ISSUE_CPL] = queue_valid_i[CL_QUEUE_CPL] && !cpl_busy_i && !issue_cpl;
    request[CL_EVT_XOR_LANE] = lane_request_i && side_room_i && !xor_lane;
    request[CL_EVT_XOR_START] = queue_valid_i[CL_QUEUE_XOR] && xor_head_known_i
        && (lane_free_i || !xor_head_waits_i) && cmd_room_o && !xor_lane;
    request[CL_EVT_ISSUE_DECODE] = queue_valid_i[CL_QUEUE_DECODE] && !dec_busy_i && !issue_decode;
    request[CL_EVT_ISSUE_VALLEY] = queue_valid_i[CL_QUEUE_VALLEY] && !valley_busy_i
        && !issue_valley;
    request[CL_EVT_ISSUE_SENSE] = queue_valid_i[CL_QUEUE_SENSE] && !sense_busy_i && !issue_sense;
    request[CL_EVT_DESC] = held_q && side_room_i;
  end

  // Lowest kind first
  assign grant_o = request & (~request + 1'b1);
  assign read_o  = (request != '0);

  always_comb begin
    pick = '{kind: CL_EVT_WRITTEN, owner: written_owner_i};
    case (1'b1)
      grant_o[CL_EVT_ABORT_DONE]: pick = '{kind: CL_EVT_ABORT_DONE, owner: abort_done_owner_i};
      grant_o[CL_EVT_ABORT]: pick = '{kind: CL_EVT_ABORT, owner: abort_owner_i};
      grant_o[CL_EVT_POST]: pick = '{kind: CL_EVT_POST, owner: post_head.owner};
      grant_o[CL_EVT_DMEM]: pick = '{kind: CL_EVT_DMEM, owner: dmem_head.owner};
      grant_o[CL_EVT_XOR]: pick = '{kind: CL_EVT_XOR, owner: xor_head.owner};
      grant_o[CL_EVT_XOR_LANE]: pick = '{kind: CL_EVT_XOR_LANE, owner: lane_owner_i};
      grant_o[CL_EVT_XOR_START]:
      pick = '{kind: CL_EVT_XOR_START, owner: queue_head_i[CL_QUEUE_XOR]};
      grant_o[CL_EVT_VALLEY]: pick = '{kind: CL_EVT_VALLEY, owner: valley_head.owner};
      grant_o[CL_EVT_SENSE]: pick = '{kind: CL_EVT_SENSE, owner: sense_head.owner};
      grant_o[CL_EVT_SOFT_GRANT]:
      pick = '{kind: CL_EVT_SOFT_GRANT, owner: queue_head_i[CL_QUEUE_SOFT]};
      grant_o[CL_EVT_ISSUE_CPL]:
      pick = '{kind: CL_EVT_ISSUE_CPL, owner: queue_head_i[CL_QUEUE_CPL]};
      grant_o[CL_EVT_ISSUE_DECODE]:
      pick = '{kind: CL_EVT_ISSUE_DECODE, owner: queue_head_i[CL_QUEUE_DECODE]};
      grant_o[CL_EVT_ISSUE_VALLEY]:
      pick = '{kind: CL_EVT_ISSUE_VALLEY, owner: queue_head_i[CL_QUEUE_VALLEY]};
      grant_o[CL_EVT_ISSUE_SENSE]:
      pick = '{kind: CL_EVT_ISSUE_SENSE, owner: queue_head_i[CL_QUEUE_SENSE]};
      grant_o[CL_EVT_DESC]: pick = '{kind: CL_EVT_DESC, owner: held_owner_q};
      default: ;
    endcase
  end

  assign read_owner_o = pick.owner;
  assign queue_pop_o[CL_QUEUE_XOR] = grant_o[CL_EVT_XOR_START];
  assign queue_pop_o[CL_QUEUE_SOFT] = grant_o[CL_EVT_SOFT_GRANT];
  assign queue_pop_o[CL_QUEUE_VALLEY] = grant_o[CL_EVT_ISSUE_VALLEY];
  assign queue_pop_o[CL_QUEUE_CPL] = grant_o[CL_EVT_ISSUE_CPL];
  assign queue_pop_o[CL_QUEUE_DECODE] = grant_o[CL_EVT_ISSUE_DECODE];
  assign queue_pop_o[CL_QUEUE_SENSE] = grant_o[CL_EVT_ISSUE_SENSE];

  // Event register into the step stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_valid_o <= 1'b0;
      soft_took_o <= 1'b0;
      evt_o <= '{kind: CL_EVT_WRITTEN, owner: '0};
    end else begin
      evt_valid_o <= read_o;
      if (read_o) evt_o <= pick;
      soft_took_o <= grant_o[CL_EVT_SOFT_GRANT] && soft_available_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (grant_o[CL_EVT_DESC]) desc_o <= held_desc_q;
    if (grant_o[CL_EVT_SENSE]) sense_o <= sense_head;
    if (grant_o[CL_EVT_DMEM]) dmem_o <= dmem_head;
    if (grant_o[CL_EVT_POST]) post_o <= post_head;
    if (grant_o[CL_EVT_VALLEY]) valley_o <= valley_head;
    if (grant_o[CL_EVT_XOR]) xor_o <= xor_head;
    if (grant_o[CL_EVT_SOFT_GRANT]) soft_slot_o <= soft_pick_i;
  end

  assign empty_o = (sense_in_count == '0) && (dmem_in_count == '0) && (post_in_count == '0)
      && (valley_in_count == '0) && (xor_in_count == '0) && !held_q;

  // Event register
  // verilog_format: off
  `CL_ASSERT(cl_sched_in_event_granted,
             read_o |=> ($past(grant_o) == (CL_EVENT_KINDS'(1) << evt_o.kind)))
  `CL_ASSERT(cl_sched_in_written_taken,
             written_valid_i |=> ((evt_o.kind == CL_EVT_WRITTEN)
                                  && (evt_o.owner == $past(written_owner_i))))
  // verilog_format: on

  // Descriptor holding register
  `CL_ASSERT(cl_sched_in_desc_take_held, desc_take |-> held_q)
  `CL_ASSERT(cl_sched_in_desc_no_ready_while_held, (held_q && !desc_take) |-> !desc_ready_o)
  `CL_ASSERT_STABLE(cl_sched_in_desc_source_stable, desc_valid_i, desc_ready_o, desc_i)
  `CL_ASSERT_STABLE(cl_sched_in_desc_held_stable, held_q, desc_take, {held_desc_q, held_owner_q})

endmodule
