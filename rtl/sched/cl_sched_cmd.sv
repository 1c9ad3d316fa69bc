// Commands built from a job context: decode request, sense command, valley
// search request and history write-back
`include "cl_assert.svh"

module cl_sched_cmd
  import cl_pkg::*;
  import cl_job_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */
    input  cl_cfg_t         cfg_i,
    input  cl_jobref_t      owner_i,
    input  cl_job_ctx_t     ctx_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output cl_dec_req_t     dec_req_o,
    output cl_sense_cmd_t   sense_cmd_o,
    output cl_valley_req_t  valley_req_o,
    output cl_hist_update_t hist_upd_o
);

  localparam logic [CL_AXI_ADDR_BITS-1:0] JobStride = CL_SLOTS_PER_JOB * CL_CW_BYTES;
  localparam logic [CL_AXI_ADDR_BITS-1:0] SlotStride = CL_CW_BYTES;

  logic        [CL_AXI_ADDR_BITS-1:0] staging_addr;
  logic                               soft_decode;
  cl_offsets_t                        soft_center;

  // Decode input address of a staged read
  assign staging_addr = cfg_i.staging_base + CL_AXI_ADDR_BITS'(owner_i.job) * JobStride
      + CL_AXI_ADDR_BITS'(ctx_i.slot) * SlotStride;

  assign soft_decode = (ctx_i.state == CL_JOB_SOFT_DECODE);
  assign soft_center = ctx_i.searched ? ctx_i.best : ctx_i.center;

  // Decode request
  always_comb begin
    dec_req_o = '0;
    dec_req_o.ctx.owner = owner_i;
    dec_req_o.ctx.step = ctx_i.step;
    dec_req_o.ctx.out_addr = {ctx_i.out_addr, CL_ADDR_LSB'(0)};
    dec_req_o.ctx.deliver = 1'b1;
    dec_req_o.src = CL_SRC_BUFFER;
    dec_req_o.src_addr = (ctx_i.step == CL_STEP_HARD) ? {ctx_i.hard_addr, CL_ADDR_LSB'(0)}
                                                      : staging_addr;
    dec_req_o.mode = CL_MODE_HARD;
    dec_req_o.die = ctx_i.die;
    dec_req_o.page_type = ctx_i.page_type;
    dec_req_o.seed = cl_page_seed(ctx_i.die, ctx_i.block, ctx_i.page, ctx_i.page_type);
    dec_req_o.codeword = ctx_i.codeword;
    dec_req_o.erased_check = ctx_i.first_read;
    if (soft_decode) begin
      dec_req_o.src = CL_SRC_SLOT;
      dec_req_o.src_addr = '0;
      dec_req_o.soft_slot = ctx_i.soft_slot;
      dec_req_o.mode = (ctx_i.step == CL_STEP_SOFT2) ? CL_MODE_SOFT2 : CL_MODE_SOFT3;
      dec_req_o.erased_check = 1'b0;
    end
  end

  // Sense command. A sweep or soft command without a known center carries a
  // walk position other than zero, and cl_sense then centers it on the
  // walk's first entry.
  always_comb begin
    sense_cmd_o = '0;
    sense_cmd_o.owner = owner_i;
    sense_cmd_o.step = ctx_i.step;
    sense_cmd_o.role = CL_ROLE_READ;
    sense_cmd_o.walk = ctx_i.walk;
    sense_cmd_o.die = ctx_i.die;
    sense_cmd_o.block = ctx_i.block;
    sense_cmd_o.page = ctx_i.page;
    sense_cmd_o.page_type = ctx_i.page_type;
    sense_cmd_o.codeword = ctx_i.codeword;
    unique case (ctx_i.state)
      CL_JOB_VALLEY_SWEEP: begin
        sense_cmd_o.walk   = CL_WALK_BITS'(!ctx_i.center_known);
        sense_cmd_o.role   = CL_ROLE_VALLEY_BASE;
        sense_cmd_o.center = ctx_i.center;
      end
      CL_JOB_VALLEY_SENSE: begin
        sense_cmd_o.walk   = '0;
        sense_cmd_o.center = ctx_i.best;
      end
      CL_JOB_SOFT_SENSE: begin
        sense_cmd_o.walk = CL_WALK_BITS'(!ctx_i.center_known);
        sense_cmd_o.role = ctx_i.soft_added ? CL_ROLE_SOFT_MINUS2 : CL_ROLE_SOFT_CENTER;
        sense_cmd_o.center = soft_center;
        sense_cmd_o.soft_slot = ctx_i.soft_slot;
      end
      default: ;
    endcase
  end

  // Valley search request
  assign valley_req_o = '{owner: owner_i, page_type: ctx_i.page_type, center: ctx_i.center};

  // History write-back of a delivered retry read
  assign hist_upd_o = '{
          group: ctx_i.block[CL_GROUP_LSB+:CL_GROUP_BITS],
          page_type: ctx_i.page_type,
          entry: ctx_i.read_entry
      };

  // The walk position goes to cl_sense unchanged
  `CL_ASSERT_INIT(cl_sched_cmd_walk_width, CL_WALK_BITS == $bits(sense_cmd_o.walk))

endmodule
