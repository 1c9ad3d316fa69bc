// Member sequencing of the XOR step, one lane per stripe in cl_xor
//
// A lane holds up to seven members of its stripe between the member record
// from cl_xor and the member's decode result. Members are sensed as their
// records arrive, but decoded one at a time in list order, so the first
// failure in list order decides the step, as in the C model, however the
// senses return. The lane asks the event pipeline for its next action (member
// sense, member decode, slot give-back, rebuild or release) and carries it
// out when the event reaches the step stage, where we also take the results
// of its members.
`include "cl_assert.svh"

module cl_sched_xor
  import cl_pkg::*;
  import cl_job_pkg::*;
(
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic            [CL_AXI_ADDR_BITS-1:0] staging_base_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  cl_xor_evt_t                            evt_head_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                   evt_take_o,
    input  logic                                   sense_room_i,
    input  logic                                   dec_room_i,
    input  logic                                   cmd_room_i,
    input  logic                                   side_room_i,
    input  logic                                   sense_free_i,
    input  logic                                   dec_free_i,
    input  logic                                   cmd_free_i,
    output logic                                   lane_request_o,
    output cl_jobref_t                             lane_owner_o,
    input  logic                                   lane_grant_i,
    output logic                                   lane_free_o,
    input  logic                                   evt_valid_i,
    input  cl_job_evt_t                            evt_i,
    input  logic                                   live_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  cl_job_ctx_t                            ctx_i,
    input  cl_sense_done_t                         sense_done_i,
    input  cl_dmem_evt_t                           dmem_evt_i,
    input  cl_post_result_t                        post_result_i,
    input  cl_xor_evt_t                            xor_evt_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                   has_lane_o,
    output cl_xor_verdict_t                        verdict_o,
    output logic                                   sense_load_o,
    output cl_sense_cmd_t                          sense_cmd_o,
    output logic                                   dec_load_o,
    output cl_dec_req_t                            dec_req_o,
    output logic                                   cmd_load_o,
    output cl_xor_cmd_t                            cmd_o,
    output logic                                   slot_free_valid_o,
    output cl_slot_free_t                          slot_free_o,
    output logic                                   log_valid_o,
    output cl_log_t                                log_o
);

  localparam int unsigned Lanes = CL_XOR_LANES;
  localparam int unsigned Positions = CL_XOR_POSITIONS;

  typedef enum logic [2:0] {
    ActNone,
    ActSense,
    ActDecode,
    ActDrain,
    ActRelease,
    ActRebuild,
    ActFinish
  } action_e;

  typedef struct packed {
    logic       busy;
    cl_jobref_t owner;
    cl_member_t members;
    cl_member_t next;
    logic       listed;
    logic       failed;
    cl_reason_e reason;
    logic       stopped;
    logic       drain;
  } lane_s;

  lane_s            [Lanes-1:0]                lane_q;
  cl_xor_position_t [Lanes-1:0][Positions-1:0] pos_q;

  // Per-lane views of the positions
  logic             [Lanes-1:0]                any_free;
  cl_xor_pos_t      [Lanes-1:0]                free_pos;
  logic             [Lanes-1:0]                any_record;
  cl_xor_pos_t      [Lanes-1:0]                record_pos;
  logic             [Lanes-1:0]                any_staged;
  cl_xor_pos_t      [Lanes-1:0]                staged_pos;
  logic             [Lanes-1:0]                any_slot;
  cl_xor_pos_t      [Lanes-1:0]                slot_pos;
  logic             [Lanes-1:0]                decoding;
  cl_xor_pos_t      [Lanes-1:0]                decoding_pos;
  logic             [Lanes-1:0]                next_staged;
  cl_xor_pos_t      [Lanes-1:0]                next_pos;
  logic             [Lanes-1:0]                after_failed;
  cl_reason_e       [Lanes-1:0]                after_reason;
  logic             [Lanes-1:0]                sensing;
  cl_xor_pos_t      [Lanes-1:0]                sensing_pos;
  cl_member_t                                  sense_member;

  assign sense_member = cl_member_t'(sense_done_i.role - CL_ROLE_XOR_BASE);

  for (genvar l = 0; l < Lanes; l++) begin : g_view
    cl_sched_xor_view u_view (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .pos_i         (pos_q[l]),
        .next_i        (lane_q[l].next),
        .any_free_o    (any_free[l]),
        .free_pos_o    (free_pos[l]),
        .any_record_o  (any_record[l]),
        .record_pos_o  (record_pos[l]),
        .any_staged_o  (any_staged[l]),
        .staged_pos_o  (staged_pos[l]),
        .any_slot_o    (any_slot[l]),
        .slot_pos_o    (slot_pos[l]),
        .decoding_o    (decoding[l]),
        .decoding_pos_o(decoding_pos[l]),
        .next_staged_o (next_staged[l]),
        .next_pos_o    (next_pos[l]),
        .after_failed_o(after_failed[l]),
        .after_reason_o(after_reason[l]),
        .sense_member_i(sense_member),
        .sensing_o     (sensing[l]),
        .sensing_pos_o (sensing_pos[l])
    );
  end

  // Next action of a lane. An aborted lane gives back every staging slot it
  // holds once the units have acknowledged, and a failed one the slots of
  // members it will not decode, then releases the accumulator after the
  // member in decode and the member list have ended.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic action_e lane_action(lane_s state, logic slot, logic staged, logic decode,
                                          logic staged_next, logic record, logic sense_room,
                                          logic dec_room, logic cmd_room, logic side_room);
    action_e next_action;
    next_action = ActNone;
    if (!state.busy) begin
      next_action = ActNone;
    end else if (state.drain) begin
      if (slot) begin
        next_action = side_room ? ActDrain : ActNone;
      end else begin
        next_action = ActFinish;
      end
    end else if (state.stopped) begin
      next_action = ActNone;
    end else if (state.failed) begin
      if (staged) begin
        next_action = side_room ? ActDrain : ActNone;
      end else if (!decode && state.listed && cmd_room) begin
        next_action = ActRelease;
      end
    end else if ((state.next == state.members) && !decode) begin
      next_action = cmd_room ? ActRebuild : ActNone;
    end else if (staged_next && !decode && dec_room) begin
      next_action = ActDecode;
    end else if (record && sense_room) begin
      next_action = ActSense;
    end
    return next_action;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  action_e      [Lanes-1:0] request_action;
  logic         [Lanes-1:0] lane_wants;
  cl_xor_lane_t             pick;
  cl_xor_lane_t             pick_q;

  always_comb begin
    for (int unsigned l = 0; l < Lanes; l++) begin
      request_action[l] = lane_action(
        lane_q[l],
        any_slot[l],
        any_staged[l],
        decoding[l],
        next_staged[l],
        any_record[l],
        sense_room_i,
        dec_room_i,
        cmd_room_i,
        side_room_i
      );
      lane_wants[l] = (request_action[l] != ActNone);
    end
  end

  // Lanes take turns
  logic turn_q;

  assign pick = (lane_wants[turn_q] || !lane_wants[!turn_q]) ? cl_xor_lane_t'(turn_q)
                                                              : cl_xor_lane_t'(!turn_q);
  assign lane_request_o = (lane_wants != '0);
  assign lane_owner_o = lane_q[pick].owner;

  // A free lane for a new stripe
  cl_xor_lane_t free_lane;

  assign lane_free_o = !lane_q[0].busy || !lane_q[1].busy;
  assign free_lane   = lane_q[0].busy ? cl_xor_lane_t'(1) : cl_xor_lane_t'(0);

  // A member record waits while its lane has no free position
  logic [Lanes-1:0] head_lane;

  always_comb begin
    evt_take_o = 1'b1;
    for (int unsigned l = 0; l < Lanes; l++) begin
      head_lane[l] = lane_q[l].busy && (lane_q[l].owner == evt_head_i.owner);
      if (head_lane[l] && (evt_head_i.kind == CL_XOR_EVT_MEMBER) && !lane_q[l].failed
          && !lane_q[l].stopped && !any_free[l]) begin
        evt_take_o = 1'b0;
      end
    end
  end

  // Lane of the event in the step stage
  cl_xor_lane_t             lane;
  lane_s                    cur;
  logic                     run;
  logic                     lane_evt;
  action_e                  action;
  cl_xor_pos_t              sense_pos;
  logic                     sense_found;
  logic                     owner_lane;

  // The lane of any other event is found by its owner in the lane registers
  // rather than from the context, because the lane select fans out widely and
  // the context arrives late from its RAM
  logic         [Lanes-1:0] owned;
  logic                     member_result;
  logic                     pick_owned;

  always_comb begin
    for (int unsigned l = 0; l < Lanes; l++) begin
      owned[l] = lane_q[l].busy && (lane_q[l].owner == evt_i.owner);
    end
  end

  assign lane_evt = evt_valid_i && (evt_i.kind == CL_EVT_XOR_LANE);
  assign lane = lane_evt ? pick_q : cl_xor_lane_t'(owned[1]);
  assign cur = lane_q[lane];
  assign run = evt_valid_i && live_i && (ctx_i.state == CL_JOB_XOR_RUN);
  assign owner_lane = cur.busy && (cur.owner == evt_i.owner);
  assign has_lane_o = (owned != '0);

  // Staleness of member records and results from the owner match alone, so
  // the step stage does not wait for the lane select
  assign member_result = run && ((owned & decoding) != '0);
  assign pick_owned = lane_q[pick_q].busy && (lane_q[pick_q].owner == evt_i.owner);
  assign sense_found = sensing[lane];
  assign sense_pos = sensing_pos[lane];

  // The action is taken again from the picked lane as it stands now. Only a
  // lane event uses it, and its lane is the pick.
  assign action = lane_action(
      lane_q[pick_q],
      any_slot[pick_q],
      any_staged[pick_q],
      decoding[pick_q],
      next_staged[pick_q],
      any_record[pick_q],
      sense_free_i,
      dec_free_i,
      cmd_free_i,
      1'b1
  );

  // Step stage
  lane_s                            lane_d;
  cl_xor_position_t [Positions-1:0] pos_d;
  logic                             lane_we;
  logic                             claim;
  cl_xor_pos_t                      action_pos;
  cl_xor_position_t                 action_entry;
  cl_xor_cmd_t                      start_cmd;
  logic                             lane_fail;
  cl_reason_e                       lane_reason;
  logic                             free_valid;
  cl_xor_pos_t                      free_index;

  always_comb begin
    unique case (action)
      ActSense:  action_pos = record_pos[pick_q];
      ActDecode: action_pos = next_pos[pick_q];
      ActDrain:  action_pos = lane_q[pick_q].drain ? slot_pos[pick_q] : staged_pos[pick_q];
      default:   action_pos = decoding_pos[pick_q];
    endcase
  end

  assign action_entry = pos_q[pick_q][action_pos];

  cl_sched_xor_cmd u_cmd (
      .staging_base_i(staging_base_i),
      .owner_i       (evt_i.owner),
      .ctx_i         (ctx_i),
      .entry_i       (action_entry),
      .sense_cmd_o   (sense_cmd_o),
      .dec_req_o     (dec_req_o),
      .cmd_o         (start_cmd)
  );

  always_comb begin
    lane_d = cur;
    pos_d = pos_q[lane];
    lane_we = 1'b0;
    claim = 1'b0;
    lane_fail = 1'b0;
    lane_reason = CL_REASON_NONE;
    free_valid = 1'b0;
    free_index = decoding_pos[lane];
    verdict_o = '0;
    verdict_o.lane = lane;
    sense_load_o = 1'b0;
    dec_load_o = 1'b0;
    cmd_load_o = 1'b0;
    slot_free_valid_o = 1'b0;
    slot_free_o = '{job: evt_i.owner.job, slot: sense_done_i.slot};
    log_valid_o = 1'b0;
    log_o = '{
        info: '0,
        gen: evt_i.owner.gen,
        job: evt_i.owner.job,
        code: CL_LOG_MEM_UNCORRECTED
    };

    cmd_o = start_cmd;

    if (evt_valid_i && live_i) begin
      unique case (evt_i.kind)
        // New stripe
        CL_EVT_XOR_START: begin
          if ((ctx_i.state == CL_JOB_XOR_WAIT) && lane_free_o) begin
            claim = 1'b1;
            cmd_load_o = 1'b1;
            verdict_o.start = 1'b1;
            verdict_o.lane = free_lane;
          end else begin
            verdict_o.stale = 1'b1;
          end
        end

        // Lane action
        CL_EVT_XOR_LANE: begin
          lane_we = 1'b1;
          if (!pick_owned || !(run || (ctx_i.state == CL_JOB_ABORTING))) begin
            verdict_o.stale = 1'b1;
            lane_we = 1'b0;
          end else begin
            unique case (action)
              ActSense: begin
                sense_load_o = run;
                verdict_o.sense = run;
                pos_d[action_pos].state = CL_POS_SENSING;
              end
              ActDecode: begin
                dec_load_o = run;
                pos_d[action_pos].state = CL_POS_DECODING;
              end
              ActDrain: begin
                free_valid = 1'b1;
                free_index = action_pos;
              end
              ActRelease: begin
                cmd_load_o = run;
                cmd_o.kind = CL_XOR_RELEASE;
                lane_d.busy = 1'b0;
                verdict_o.fail = 1'b1;
                verdict_o.reason = lane_q[pick_q].reason;
              end
              ActRebuild: begin
                cmd_load_o = run;
                cmd_o.kind = CL_XOR_REBUILD;
                lane_d.busy = 1'b0;
                verdict_o.rebuild = 1'b1;
              end
              ActFinish: begin
                lane_d.busy = 1'b0;
                verdict_o.finish = 1'b1;
              end
              default: begin
                verdict_o.stale = 1'b1;
                lane_we = 1'b0;
              end
            endcase
            // Only the slot give-back and the end of an aborted lane go on
            // after the abort
            if (!run && (action != ActDrain) && (action != ActFinish)) begin
              verdict_o.stale = 1'b1;
              lane_we = 1'b0;
            end
          end
        end

        // Member record, list error or accumulator error from cl_xor
        CL_EVT_XOR: begin
          if (run && owner_lane) begin
            lane_we = 1'b1;
            unique case (xor_evt_i.kind)
              CL_XOR_EVT_MEMBER: begin
                lane_d.listed = xor_evt_i.last;
                if (!cur.failed) begin
                  pos_d[free_pos[lane]] = '{
                      state: CL_POS_RECORD,
                      member: xor_evt_i.member,
                      addr: '{
                          die: xor_evt_i.die,
                          block: xor_evt_i.block,
                          page: xor_evt_i.page,
                          page_type: xor_evt_i.page_type,
                          codeword: xor_evt_i.codeword
                      },
                      slot: '0,
                      reason: CL_REASON_NONE
                  };
                end
              end
              CL_XOR_EVT_LIST_ERROR: begin
                log_valid_o = 1'b1;
                log_o.code = CL_LOG_AXI_READ;
                log_o.info = CL_LOG_INFO_BITS'(xor_evt_i.member);
                lane_d.listed = 1'b1;
                lane_fail = 1'b1;
                lane_reason = CL_REASON_STRIPE;
              end
              default: begin
                // cl_xor sends nothing more for the stripe after an
                // accumulator error
                log_valid_o = 1'b1;
                log_o.info = CL_LOG_INFO_BITS'(CL_MEM_XOR);
                lane_d.listed = 1'b1;
                lane_fail = 1'b1;
                lane_reason = CL_REASON_MEMORY;
              end
            endcase
          end
          verdict_o.stale = !(run && has_lane_o);
        end

        // Member sense result
        CL_EVT_SENSE: begin
          if (run && owner_lane && sense_found) begin
            lane_we = 1'b1;
            slot_free_o.slot = sense_done_i.slot;
            pos_d[sense_pos].slot = sense_done_i.slot;
            if (cur.failed) begin
              free_valid = 1'b1;
              free_index = sense_pos;
            end else if (sense_done_i.ok) begin
              pos_d[sense_pos].state = CL_POS_STAGED;
            end else begin
              slot_free_valid_o = 1'b1;
              pos_d[sense_pos].state = CL_POS_FAILED;
              pos_d[sense_pos].reason = sense_done_i.reason;
              if (sense_member == cur.next) begin
                lane_fail   = 1'b1;
                lane_reason = sense_done_i.reason;
              end
            end
          end
        end

        // Load or decode result of the member in decode
        CL_EVT_DMEM, CL_EVT_POST: begin
          if (run && owner_lane && decoding[lane]) begin
            lane_we = 1'b1;
            free_valid = 1'b1;
            if (evt_i.kind == CL_EVT_DMEM) begin
              lane_fail = 1'b1;
              if (dmem_evt_i.kind == CL_DMEM_EVT_LOAD_ERROR) begin
                lane_reason = CL_REASON_AXI;
              end else begin
                log_valid_o = (dmem_evt_i.kind == CL_DMEM_EVT_MEMORY);
                log_o.info  = CL_LOG_INFO_BITS'(dmem_evt_i.mem);
                lane_reason = CL_REASON_MEMORY;
              end
            end else begin
              unique case (post_result_i.outcome)
                CL_POST_ACCUMULATED: begin
                  lane_d.next = cur.next + 1'b1;
                  if (after_failed[lane]) begin
                    lane_fail   = 1'b1;
                    lane_reason = after_reason[lane];
                  end
                end
                CL_POST_MEMORY: begin
                  log_valid_o = 1'b1;
                  log_o.info  = CL_LOG_INFO_BITS'(post_result_i.mem);
                  lane_fail   = 1'b1;
                  lane_reason = CL_REASON_MEMORY;
                end
                default: begin
                  lane_fail   = 1'b1;
                  lane_reason = CL_REASON_STRIPE;
                end
              endcase
            end
          end
          verdict_o.stale = !member_result;
        end

        // The abort stops the lane, and once acknowledged the lane gives its
        // slots back
        CL_EVT_ABORT: begin
          if (has_lane_o && (ctx_i.state == CL_JOB_XOR_RUN)) begin
            lane_we = 1'b1;
            lane_d.stopped = 1'b1;
          end
        end

        CL_EVT_ABORT_DONE: begin
          if (has_lane_o) begin
            lane_we = 1'b1;
            lane_d.drain = 1'b1;
          end
        end

        default: ;
      endcase
    end

    // Position given up with its staging slot
    if (free_valid) begin
      slot_free_valid_o = 1'b1;
      slot_free_o.slot = pos_d[free_index].slot;
      pos_d[free_index].state = CL_POS_FREE;
    end

    // The first failure in list order decides
    if (lane_fail && !cur.failed) begin
      lane_d.failed = 1'b1;
      lane_d.reason = lane_reason;
    end
  end

  // Lane state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_q <= '0;
      pos_q  <= '0;
      turn_q <= 1'b0;
      pick_q <= '0;
    end else begin
      if (lane_grant_i) begin
        turn_q <= !pick;
        pick_q <= pick;
      end
      if (claim) begin
        lane_q[free_lane] <= '{
            busy: 1'b1,
            owner: evt_i.owner,
            members: ctx_i.stripe_members,
            next: '0,
            listed: 1'b0,
            failed: 1'b0,
            reason: CL_REASON_NONE,
            stopped: 1'b0,
            drain: 1'b0
        };
        for (int unsigned p = 0; p < Positions; p++) begin
          pos_q[free_lane][p].state <= CL_POS_FREE;
        end
      end else if (lane_we) begin
        lane_q[lane] <= lane_d;
        pos_q[lane]  <= pos_d;
        if (!lane_d.busy) begin
          for (int unsigned p = 0; p < Positions; p++) begin
            pos_q[lane][p].state <= CL_POS_FREE;
          end
        end
      end
    end
  end

  // verilog_format: off
  `CL_ASSERT(cl_sched_xor_grant_requested, lane_grant_i |-> lane_request_o)
  `CL_ASSERT(cl_sched_xor_member_position,
             (run && owner_lane && (evt_i.kind == CL_EVT_XOR)
              && (xor_evt_i.kind == CL_XOR_EVT_MEMBER) && !cur.failed) |-> any_free[lane])
  `CL_ASSERT(cl_sched_xor_member_sense_known,
             (run && (evt_i.kind == CL_EVT_SENSE) && (sense_done_i.role >= CL_ROLE_XOR_BASE))
             |-> (owner_lane && sense_found))
  `CL_ASSERT(cl_sched_xor_result_expected,
             (run && ((evt_i.kind == CL_EVT_POST) || (evt_i.kind == CL_EVT_DMEM)))
             |-> (owner_lane && decoding[lane]))
  // A member decode only from a staged member, the next one in list order
  `CL_ASSERT(cl_sched_xor_decode_staged,
             dec_load_o |-> ((action_entry.state == CL_POS_STAGED) && (action_entry.member == cur.next)))
  `CL_ASSERT(cl_sched_xor_one_decode, dec_load_o |-> !decoding[lane])
  `CL_ASSERT(cl_sched_xor_member_count, (evt_valid_i && run && owner_lane)
                                        |-> (cur.next <= cur.members))
  `CL_ASSERT(cl_sched_xor_lane_in_context,
             (evt_valid_i && live_i && !lane_evt && has_lane_o) |-> (ctx_i.xor_lane == lane))
  `CL_ASSERT(cl_sched_xor_lane_owners,
             (lane_q[0].busy && lane_q[1].busy) |-> (lane_q[0].owner.job != lane_q[1].owner.job))
  // verilog_format: on

endmodule
