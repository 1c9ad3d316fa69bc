// Commands of the XOR step: the member sense and the member decode of the
// position a lane acts on, and the stripe command of the job
`include "cl_assert.svh"

module cl_sched_xor_cmd
  import cl_pkg::*;
  import cl_job_pkg::*;
(
    input  logic             [CL_AXI_ADDR_BITS-1:0] staging_base_i,
    input  cl_jobref_t                              owner_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  cl_job_ctx_t                             ctx_i,
    input  cl_xor_position_t                        entry_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output cl_sense_cmd_t                           sense_cmd_o,
    output cl_dec_req_t                             dec_req_o,
    output cl_xor_cmd_t                             cmd_o
);

  localparam logic [CL_AXI_ADDR_BITS-1:0] JobStride = CL_SLOTS_PER_JOB * CL_CW_BYTES;
  localparam logic [CL_AXI_ADDR_BITS-1:0] SlotStride = CL_CW_BYTES;

  logic [CL_AXI_ADDR_BITS-1:0] member_addr;

  assign member_addr = staging_base_i + CL_AXI_ADDR_BITS'(owner_i.job) * JobStride
      + CL_AXI_ADDR_BITS'(entry_i.slot) * SlotStride;

  // Member sense
  always_comb begin
    sense_cmd_o = '0;
    sense_cmd_o.owner = owner_i;
    sense_cmd_o.step = CL_STEP_XOR;
    sense_cmd_o.role = CL_ROLE_XOR_BASE + cl_role_t'(entry_i.member);
    sense_cmd_o.die = entry_i.addr.die;
    sense_cmd_o.block = entry_i.addr.block;
    sense_cmd_o.page = entry_i.addr.page;
    sense_cmd_o.page_type = entry_i.addr.page_type;
    sense_cmd_o.codeword = entry_i.addr.codeword;
  end

  // Member decode from its staging slot
  always_comb begin
    dec_req_o = '0;
    dec_req_o.ctx.owner = owner_i;
    dec_req_o.ctx.step = CL_STEP_XOR;
    dec_req_o.ctx.out_addr = {ctx_i.out_addr, CL_ADDR_LSB'(0)};
    dec_req_o.ctx.xor_member = 1'b1;
    dec_req_o.src = CL_SRC_BUFFER;
    dec_req_o.src_addr = member_addr;
    dec_req_o.mode = CL_MODE_HARD;
    dec_req_o.die = entry_i.addr.die;
    dec_req_o.page_type = entry_i.addr.page_type;
    dec_req_o.seed = cl_page_seed(entry_i.addr.die, entry_i.addr.block, entry_i.addr.page,
                                  entry_i.addr.page_type);
    dec_req_o.codeword = entry_i.addr.codeword;
  end

  // Stripe start, the lane's step changes the kind
  assign cmd_o = '{
          kind: CL_XOR_START,
          owner: owner_i,
          list_addr: {ctx_i.stripe_addr, CL_ADDR_LSB'(0)},
          members: ctx_i.stripe_members,
          even: !ctx_i.stripe_members[0],
          out_addr: {ctx_i.out_addr, CL_ADDR_LSB'(0)}
      };

  `CL_ASSERT_INIT(cl_sched_xor_cmd_role_range,
                  (int'(CL_ROLE_XOR_BASE) + (1 << CL_MEMBER_BITS)) <= (1 << $bits(cl_role_t)))

endmodule
