// Positions of one XOR lane as its next action needs them: the lowest
// position in each state, where the next member and the one after it stand,
// and the position that senses a given member
`include "cl_assert.svh"

module cl_sched_xor_view
  import cl_pkg::*;
  import cl_job_pkg::*;
(
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  cl_xor_position_t [CL_XOR_POSITIONS-1:0] pos_i,
    input  cl_member_t                              next_i,
    output logic                                    any_free_o,
    output cl_xor_pos_t                             free_pos_o,
    output logic                                    any_record_o,
    output cl_xor_pos_t                             record_pos_o,
    output logic                                    any_staged_o,
    output cl_xor_pos_t                             staged_pos_o,
    output logic                                    any_slot_o,
    output cl_xor_pos_t                             slot_pos_o,
    output logic                                    decoding_o,
    output cl_xor_pos_t                             decoding_pos_o,
    output logic                                    next_staged_o,
    output cl_xor_pos_t                             next_pos_o,
    output logic                                    after_failed_o,
    output cl_reason_e                              after_reason_o,
    input  cl_member_t                              sense_member_i,
    output logic                                    sensing_o,
    output cl_xor_pos_t                             sensing_pos_o
);

  logic [CL_XOR_POSITIONS-1:0] next_match;
  logic [CL_XOR_POSITIONS-1:0] after_match;
  logic [CL_XOR_POSITIONS-1:0] in_decode;

  always_comb begin
    any_free_o = 1'b0;
    free_pos_o = '0;
    any_record_o = 1'b0;
    record_pos_o = '0;
    any_staged_o = 1'b0;
    staged_pos_o = '0;
    any_slot_o = 1'b0;
    slot_pos_o = '0;
    decoding_o = 1'b0;
    decoding_pos_o = '0;
    next_staged_o = 1'b0;
    next_pos_o = '0;
    sensing_o = 1'b0;
    sensing_pos_o = '0;
    for (int p = CL_XOR_POSITIONS - 1; p >= 0; p--) begin
      next_match[p]  = (pos_i[p].state != CL_POS_FREE) && (pos_i[p].member == next_i);
      after_match[p] = (pos_i[p].state != CL_POS_FREE) && (pos_i[p].member == next_i + 1'b1);
      if (pos_i[p].state == CL_POS_FREE) begin
        any_free_o = 1'b1;
        free_pos_o = cl_xor_pos_t'(p);
      end
      if (pos_i[p].state == CL_POS_RECORD) begin
        any_record_o = 1'b1;
        record_pos_o = cl_xor_pos_t'(p);
      end
      if (pos_i[p].state == CL_POS_STAGED) begin
        any_staged_o = 1'b1;
        staged_pos_o = cl_xor_pos_t'(p);
      end
      if ((pos_i[p].state == CL_POS_STAGED) || (pos_i[p].state == CL_POS_DECODING)) begin
        any_slot_o = 1'b1;
        slot_pos_o = cl_xor_pos_t'(p);
      end
      in_decode[p] = (pos_i[p].state == CL_POS_DECODING);
      if (in_decode[p]) begin
        decoding_o = 1'b1;
        decoding_pos_o = cl_xor_pos_t'(p);
      end
      if (next_match[p] && (pos_i[p].state == CL_POS_STAGED)) begin
        next_staged_o = 1'b1;
        next_pos_o = cl_xor_pos_t'(p);
      end
      if ((pos_i[p].state == CL_POS_SENSING) && (pos_i[p].member == sense_member_i)) begin
        sensing_o = 1'b1;
        sensing_pos_o = cl_xor_pos_t'(p);
      end
    end
  end

  // Failed member right after the one in decode
  always_comb begin
    after_failed_o = 1'b0;
    after_reason_o = CL_REASON_NONE;
    for (int unsigned p = 0; p < CL_XOR_POSITIONS; p++) begin
      if (after_match[p] && (pos_i[p].state == CL_POS_FAILED)) begin
        after_failed_o = 1'b1;
        after_reason_o = pos_i[p].reason;
      end
    end
  end

  // Members are decoded one at a time
  `CL_ASSERT(cl_sched_xor_view_one_decoding, $onehot0(in_decode))

endmodule
