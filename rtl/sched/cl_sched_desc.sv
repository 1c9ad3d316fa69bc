// Checks of a new descriptor and the first context of its job
`include "cl_assert.svh"

module cl_sched_desc
  import cl_pkg::*;
  import cl_job_pkg::*;
(
    input  cl_desc_t       desc_i,
    output cl_desc_check_t check_o,
    output logic           bad_o,
    output cl_step_mask_t  runnable_o,
    output cl_job_ctx_t    ctx_o
);

  localparam int unsigned StepHard = int'(CL_STEP_HARD);
  localparam int unsigned StepRetry = int'(CL_STEP_RETRY);
  localparam int unsigned StepValley = int'(CL_STEP_VALLEY);
  localparam int unsigned StepSoft2 = int'(CL_STEP_SOFT2);
  localparam int unsigned StepSoft3 = int'(CL_STEP_SOFT3);
  localparam int unsigned StepXor = int'(CL_STEP_XOR);
  localparam cl_step_mask_t BuiltSteps = cl_step_mask_t'(
      (1 << StepHard) | (1 << StepRetry) | (1 << StepValley) | (1 << StepSoft2) | (1 << StepSoft3)
      | (int'(CL_XOR_EN) << StepXor)
  );

  // Descriptor checks
  always_comb begin
    check_o.reserved = (desc_i.reserved0 != '0) || (desc_i.reserved1 != '0)
        || (desc_i.reserved2 != '0) || (desc_i.reserved6 != '0) || (desc_i.reserved7 != '0);
    check_o.page_type = (desc_i.page_type == 2'd3);
    check_o.mask_zero = (desc_i.step_mask == '0);
    check_o.out_align = (desc_i.out_addr[CL_ADDR_LSB-1:0] != '0);
    check_o.hard_align = desc_i.step_mask[StepHard] && (desc_i.hard_addr[CL_ADDR_LSB-1:0] != '0);
    check_o.xor_fields = CL_XOR_EN && desc_i.step_mask[StepXor]
        && ((desc_i.stripe_addr[CL_ADDR_LSB-1:0] != '0) || (desc_i.stripe_members == '0));
  end

  assign bad_o = (check_o != '0);
  assign runnable_o = desc_i.step_mask & BuiltSteps;

  // First context
  always_comb begin
    ctx_o = '0;
    ctx_o.desc_tag = desc_i.desc_tag;
    ctx_o.step_mask = runnable_o;
    ctx_o.die = desc_i.die;
    ctx_o.page_type = cl_page_type_e'(desc_i.page_type);
    ctx_o.codeword = desc_i.codeword;
    ctx_o.block = desc_i.block;
    ctx_o.page = desc_i.page;
    ctx_o.hard_addr = desc_i.hard_addr[CL_AXI_ADDR_BITS-1:CL_ADDR_LSB];
    ctx_o.out_addr = desc_i.out_addr[CL_AXI_ADDR_BITS-1:CL_ADDR_LSB];
    ctx_o.stripe_addr = desc_i.stripe_addr[CL_AXI_ADDR_BITS-1:CL_ADDR_LSB];
    ctx_o.stripe_members = desc_i.stripe_members;
    ctx_o.first_read = 1'b1;
    ctx_o.step = CL_STEP_NONE;
  end

  `CL_ASSERT_INIT(cl_sched_desc_mask_width, $bits(cl_step_mask_t) == CL_STEPS)

endmodule
