// Local registers of the register block
//
// These are the configuration with its range checks, control, the interrupt
// status and mask, REG_ERROR, the abort request and error injection. cl_regs
// decodes the access and hands us a full-word write to one of these
// registers, which takes effect in the next cycle. The read data follows the
// address in the same cycle, and cl_regs registers it as its answer. Our
// refusals go out to cl_regs, which sets them beside those of the other
// units and hands the whole set back for REG_ERROR.
`include "cl_assert.svh"

module cl_regs_local
  import cl_pkg::*;
  import cl_reg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic live_i,

    input  logic         write_i,
    input  cl_reg_addr_t addr_i,
    input  cl_reg_data_t wdata_i,
    output cl_reg_data_t rdata_o,

    output logic                         config_refused_o,
    output logic                         abort_refused_o,
    input  logic [CL_REG_ERROR_BITS-1:0] reg_error_set_i,

    input logic                                     cpl_pending_i,
    input logic                                     log_pending_i,
    input logic                                     timeout_i,
    input logic                                     mem_uncorrected_i,
    input logic [cl_job_pkg::CL_JOB_COUNT_BITS-1:0] active_jobs_i,
    input logic [cl_job_pkg::CL_JOB_COUNT_BITS-1:0] quarantined_i,
    input logic                                     idle_i,

    output cl_cfg_t cfg_o,

    output logic                         abort_req_valid_o,
    input  logic                         abort_req_ready_i,
    output logic [CL_ABORT_TAG_BITS-1:0] abort_req_tag_o,

    output cl_inject_t inject_o,
    input  logic       inject_done_i,
    input  logic       inject_missed_i,

    output logic irq_o
);

  localparam cl_reg_data_t LengthReset = CL_REG_RETRY_LENGTH_RESET;

  // Control and configuration
  logic                                                                  enable_q;
  logic         [             CL_IRQ_BITS-1:0]                           irq_mask_q;
  logic         [             CL_IRQ_BITS-1:0]                           irq_status;
  logic         [             CL_IRQ_BITS-1:0]                           irq_sticky_q;
  logic         [             CL_IRQ_BITS-1:0]                           irq_set;
  logic         [             CL_IRQ_BITS-1:0]                           irq_clear;
  logic                                                                  irq_q;
  logic         [       CL_REG_ERROR_BITS-1:0]                           reg_error_q;
  logic         [      31:CL_STAGING_BASE_LSB]                           staging_base_q;
  logic         [CL_ERASED_THRESHOLD_BITS-1:0]                           erased_threshold_q;
  logic         [     CL_RETRY_LIMIT_BITS-1:0]                           retry_limit_q;
  cl_iter_t                                                              iter_limit_q;
  logic         [       CL_STEP_SIZE_BITS-1:0]                           soft_step_q;
  logic         [       CL_STEP_SIZE_BITS-1:0]                           sweep_step_q;
  logic         [   CL_RESTART_LIMIT_BITS-1:0]                           restart_limit_q;
  logic         [        CL_WATCHDOG_BITS-1:0]                           watchdog_q;
  logic         [           CL_PAGE_TYPES-1:0][CL_RETRY_LENGTH_BITS-1:0] retry_length_q;
  cl_reg_data_t                                                          local_rdata;

  logic         [     CL_RETRY_LIMIT_BITS-1:0]                           retry_limit_new;
  cl_iter_t                                                              iter_limit_new;
  logic         [           CL_PAGE_TYPES-1:0][CL_RETRY_LENGTH_BITS-1:0] retry_length_new;
  logic                                                                  retry_limit_ok;
  logic                                                                  iter_limit_ok;
  logic                                                                  retry_length_ok;
  logic                                                                  config_refused;

  // Abort request
  logic                                                                  abort_write;
  logic                                                                  abort_refused;
  logic                                                                  abort_waiting_q;
  logic         [       CL_ABORT_TAG_BITS-1:0]                           abort_tag_q;

  // Error injection
  logic                                                                  inject_write;
  cl_inject_t                                                            inject_new;
  logic                                                                  inject_ok;
  cl_inject_t                                                            inject_q;
  logic                                                                  inject_applied;
  logic                                                                  inject_missed_q;
  logic                                                                  inject_fresh_q;

  // Configuration range checks, each write is taken or refused whole
  assign retry_limit_new = wdata_i[CL_RETRY_LIMIT_BITS-1:0];
  assign iter_limit_new  = wdata_i[CL_ITER_BITS-1:0];
  function automatic logic in_range(int unsigned value, int unsigned low, int unsigned high);
    return (value >= low) && (value <= high);
  endfunction

  assign retry_limit_ok = in_range(32'(retry_limit_new), CL_RETRY_LIMIT_MIN, CL_RETRY_LIMIT_MAX);
  assign iter_limit_ok  = in_range(32'(iter_limit_new), CL_ITER_LIMIT_MIN, CL_ITER_LIMIT_MAX);

  always_comb begin
    retry_length_ok = 1'b1;
    for (int unsigned t = 0; t < CL_PAGE_TYPES; t++) begin
      retry_length_new[t] = wdata_i[t*CL_RETRY_LENGTH_STRIDE+:CL_RETRY_LENGTH_BITS];
      if (!in_range(32'(retry_length_new[t]), CL_RETRY_LENGTH_MIN, CL_RETRY_LENGTH_MAX)) begin
        retry_length_ok = 1'b0;
      end
    end
  end

  always_comb begin
    config_refused = 1'b0;
    if (write_i) begin
      case (addr_i)
        CL_REG_RETRY_LIMIT: config_refused = !retry_limit_ok;
        CL_REG_ITER_LIMIT: config_refused = !iter_limit_ok;
        CL_REG_RETRY_LENGTH: config_refused = !retry_length_ok;
        CL_REG_ERR_INJECT: config_refused = !inject_ok;
        default: config_refused = 1'b0;
      endcase
    end
  end

  // Abort request, one waits at a time and a write while it waits is
  // refused, even in the cycle cl_sched takes it
  assign abort_write   = write_i && (addr_i == CL_REG_ABORT);
  assign abort_refused = abort_write && abort_waiting_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_waiting_q <= 1'b0;
      abort_tag_q <= '0;
    end else begin
      if (abort_write && !abort_waiting_q) begin
        abort_waiting_q <= 1'b1;
        abort_tag_q <= wdata_i[CL_ABORT_TAG_BITS-1:0];
      end else if (abort_req_ready_i) begin
        abort_waiting_q <= 1'b0;
      end
    end
  end

  assign abort_req_valid_o = abort_waiting_q;
  assign abort_req_tag_o = abort_tag_q;

  // Error injection. A write replaces the request whole, and when it comes
  // in the cycle the old request is applied the new one stays armed. cl_dmem
  // reports an engine memory injection one cycle after it takes it, so a
  // report in the cycle after a write belongs to the request it replaced.
  assign inject_write = write_i && (addr_i == CL_REG_ERR_INJECT);
  assign inject_new = '{
          armed: wdata_i[CL_INJECT_ARM_BIT],
          mem: cl_mem_e'(wdata_i[CL_INJECT_MEM_LSB+:CL_INJECT_MEM_BITS]),
          engine: wdata_i[CL_INJECT_ENGINE_BIT],
          double_bit: wdata_i[CL_INJECT_DOUBLE_BIT],
          at_iter: wdata_i[CL_INJECT_AT_ITER_BIT],
          iter: wdata_i[CL_INJECT_ITER_LSB+:CL_ITER_BITS]
      };
  assign inject_ok = (32'(inject_new.iter) <= CL_INJECT_ITER_MAX)
                     && (CL_XOR_EN || (inject_new.mem != CL_MEM_XOR));
  assign inject_applied = inject_done_i;

  // A request an iteration-bound decode did not reach is retired as missed
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inject_q <= '0;
      inject_missed_q <= 1'b0;
      inject_fresh_q <= 1'b0;
    end else begin
      inject_fresh_q <= inject_write && inject_ok;
      if (inject_write && inject_ok) begin
        inject_q <= inject_new;
        inject_missed_q <= 1'b0;
      end else if (inject_done_i && !inject_fresh_q) begin
        inject_q.armed <= 1'b0;
      end else if (inject_missed_i && inject_q.armed && !inject_fresh_q) begin
        inject_q.armed  <= 1'b0;
        inject_missed_q <= 1'b1;
      end
    end
  end

  // The units see armed low for a cycle after every accepted write, so one
  // that binds a request to a decode knows a new request from an old one
  always_comb begin
    inject_o = inject_q;
    inject_o.armed = inject_q.armed && !inject_fresh_q;
  end

  // Interrupt status. The first three bits are levels, so a
  // write-one-to-clear finds them set again while their cause remains; the
  // others are held until cleared, and a new event wins over a clear.
  always_comb begin
    irq_set = '0;
    irq_set[CL_IRQ_TIMEOUT_BIT] = timeout_i;
    irq_set[CL_IRQ_MEMORY_BIT] = mem_uncorrected_i;
    irq_set[CL_IRQ_INJECTED_BIT] = inject_applied;
    irq_clear = '0;
    if (write_i && (addr_i == CL_REG_IRQ_STATUS)) begin
      irq_clear = wdata_i[CL_IRQ_BITS-1:0] & CL_IRQ_STICKY;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_sticky_q <= '0;
    end else begin
      irq_sticky_q <= ((irq_sticky_q & ~irq_clear) | irq_set) & CL_IRQ_STICKY;
    end
  end

  always_comb begin
    irq_status = irq_sticky_q;
    irq_status[CL_IRQ_CPL_BIT] = cpl_pending_i;
    irq_status[CL_IRQ_ERRLOG_BIT] = log_pending_i;
    irq_status[CL_IRQ_REG_ERROR_BIT] = (reg_error_q != '0);
  end


  // Registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
      irq_mask_q <= '0;
      reg_error_q <= '0;
      staging_base_q <= '0;
      erased_threshold_q <= CL_ERASED_THRESHOLD_BITS'(CL_REG_ERASED_THRESHOLD_RESET);
      retry_limit_q <= CL_RETRY_LIMIT_BITS'(CL_REG_RETRY_LIMIT_RESET);
      iter_limit_q <= CL_ITER_BITS'(CL_REG_ITER_LIMIT_RESET);
      soft_step_q <= CL_REG_STEPS_RESET[CL_STEPS_SOFT_LSB+:CL_STEP_SIZE_BITS];
      sweep_step_q <= CL_REG_STEPS_RESET[CL_STEPS_SWEEP_LSB+:CL_STEP_SIZE_BITS];
      restart_limit_q <= CL_RESTART_LIMIT_BITS'(CL_REG_RESTART_LIMIT_RESET);
      watchdog_q <= '0;
      for (int unsigned t = 0; t < CL_PAGE_TYPES; t++) begin
        retry_length_q[t] <= LengthReset[t*CL_RETRY_LENGTH_STRIDE+:CL_RETRY_LENGTH_BITS];
      end
    end else begin
      if (write_i) begin
        case (addr_i)
          CL_REG_CTRL: enable_q <= wdata_i[CL_CTRL_ENABLE_BIT];
          CL_REG_IRQ_MASK: irq_mask_q <= wdata_i[CL_IRQ_BITS-1:0];
          CL_REG_STAGING_BASE: staging_base_q <= wdata_i[31:CL_STAGING_BASE_LSB];
          CL_REG_ERASED_THRESHOLD: erased_threshold_q <= wdata_i[CL_ERASED_THRESHOLD_BITS-1:0];
          CL_REG_RETRY_LIMIT: if (retry_limit_ok) retry_limit_q <= retry_limit_new;
          CL_REG_ITER_LIMIT: if (iter_limit_ok) iter_limit_q <= iter_limit_new;
          CL_REG_STEPS: begin
            soft_step_q  <= wdata_i[CL_STEPS_SOFT_LSB+:CL_STEP_SIZE_BITS];
            sweep_step_q <= wdata_i[CL_STEPS_SWEEP_LSB+:CL_STEP_SIZE_BITS];
          end
          CL_REG_RESTART_LIMIT: restart_limit_q <= wdata_i[CL_RESTART_LIMIT_BITS-1:0];
          CL_REG_WATCHDOG: watchdog_q <= wdata_i[CL_WATCHDOG_BITS-1:0];
          CL_REG_RETRY_LENGTH: if (retry_length_ok) retry_length_q <= retry_length_new;
          default: ;
        endcase
      end

      // A new refusal wins over a clear in the same cycle
      if (write_i && (addr_i == CL_REG_REG_ERROR)) begin
        reg_error_q <= (reg_error_q & ~wdata_i[CL_REG_ERROR_BITS-1:0]) | reg_error_set_i;
      end else begin
        reg_error_q <= reg_error_q | reg_error_set_i;
      end
    end
  end

  // Reads
  always_comb begin
    local_rdata = '0;
    case (addr_i)
      CL_REG_ID: local_rdata = CL_REG_ID_VALUE;
      CL_REG_BUILD: begin
        local_rdata[CL_BUILD_Z_LSB+:CL_BUILD_Z_BITS] = CL_BUILD_Z_BITS'(cl_code_pkg::CL_Z);
        local_rdata[CL_BUILD_XOR_BIT] = CL_XOR_EN;
        local_rdata[CL_BUILD_HISTORY_BIT] = CL_HISTORY_EN;
      end
      CL_REG_RELEASE: begin
        local_rdata[CL_RELEASE_MAJOR_LSB+:CL_RELEASE_FIELD_BITS] = CL_RELEASE_MAJOR;
        local_rdata[CL_RELEASE_MINOR_LSB+:CL_RELEASE_FIELD_BITS] = CL_RELEASE_MINOR;
      end
      CL_REG_CTRL: local_rdata[CL_CTRL_ENABLE_BIT] = enable_q;
      CL_REG_STATUS: begin
        local_rdata[CL_STATUS_ACTIVE_LSB+:CL_STATUS_COUNT_BITS] = active_jobs_i;
        local_rdata[CL_STATUS_QUARANTINED_LSB+:CL_STATUS_COUNT_BITS] = quarantined_i;
        local_rdata[CL_STATUS_IDLE_BIT] = idle_i;
        local_rdata[CL_STATUS_ABORT_WAITING_BIT] = abort_waiting_q;
      end
      CL_REG_IRQ_STATUS: local_rdata[CL_IRQ_BITS-1:0] = irq_status;
      CL_REG_IRQ_MASK: local_rdata[CL_IRQ_BITS-1:0] = irq_mask_q;
      CL_REG_REG_ERROR: local_rdata[CL_REG_ERROR_BITS-1:0] = reg_error_q;
      CL_REG_STAGING_BASE: local_rdata[31:CL_STAGING_BASE_LSB] = staging_base_q;
      CL_REG_ERASED_THRESHOLD: local_rdata[CL_ERASED_THRESHOLD_BITS-1:0] = erased_threshold_q;
      CL_REG_RETRY_LIMIT: local_rdata[CL_RETRY_LIMIT_BITS-1:0] = retry_limit_q;
      CL_REG_ITER_LIMIT: local_rdata[CL_ITER_BITS-1:0] = iter_limit_q;
      CL_REG_STEPS: begin
        local_rdata[CL_STEPS_SOFT_LSB+:CL_STEP_SIZE_BITS]  = soft_step_q;
        local_rdata[CL_STEPS_SWEEP_LSB+:CL_STEP_SIZE_BITS] = sweep_step_q;
      end
      CL_REG_RESTART_LIMIT: local_rdata[CL_RESTART_LIMIT_BITS-1:0] = restart_limit_q;
      CL_REG_WATCHDOG: local_rdata[CL_WATCHDOG_BITS-1:0] = watchdog_q;
      CL_REG_RETRY_LENGTH: begin
        for (int unsigned t = 0; t < CL_PAGE_TYPES; t++) begin
          local_rdata[t*CL_RETRY_LENGTH_STRIDE+:CL_RETRY_LENGTH_BITS] = retry_length_q[t];
        end
      end
      CL_REG_ERR_INJECT: begin
        local_rdata[CL_INJECT_ARM_BIT] = inject_q.armed;
        local_rdata[CL_INJECT_MEM_LSB+:CL_INJECT_MEM_BITS] = inject_q.mem;
        local_rdata[CL_INJECT_ENGINE_BIT] = inject_q.engine;
        local_rdata[CL_INJECT_DOUBLE_BIT] = inject_q.double_bit;
        local_rdata[CL_INJECT_AT_ITER_BIT] = inject_q.at_iter;
        local_rdata[CL_INJECT_MISSED_BIT] = inject_missed_q;
        local_rdata[CL_INJECT_ITER_LSB+:CL_ITER_BITS] = inject_q.iter;
      end
      default: local_rdata = '0;
    endcase
  end

  // Configuration
  always_comb begin
    cfg_o = '0;
    cfg_o.enable = enable_q;
    cfg_o.staging_base = {staging_base_q, CL_STAGING_BASE_LSB'(0)};
    cfg_o.erased_threshold = erased_threshold_q;
    cfg_o.retry_limit = retry_limit_q;
    cfg_o.retry_length = retry_length_q;
    cfg_o.iter_limit = iter_limit_q;
    cfg_o.soft_step = soft_step_q;
    cfg_o.sweep_step = sweep_step_q;
    cfg_o.restart_limit = restart_limit_q;
    cfg_o.watchdog = watchdog_q;
  end

  // Interrupt
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= live_i && ((irq_status & irq_mask_q) != '0);
    end
  end

  assign irq_o = irq_q;

  assign config_refused_o = config_refused;
  assign abort_refused_o = abort_refused;
  assign rdata_o = local_rdata;

  `CL_ASSERT(cl_regs_retry_limit_range, in_range(32'(retry_limit_q), CL_RETRY_LIMIT_MIN,
                                                 CL_RETRY_LIMIT_MAX))
  `CL_ASSERT(cl_regs_iter_limit_range, in_range(32'(iter_limit_q), CL_ITER_LIMIT_MIN,
                                                CL_ITER_LIMIT_MAX))
  `CL_ASSERT_STABLE(cl_regs_abort_held, abort_req_valid_o, abort_req_ready_i, abort_req_tag_o)
  `CL_ASSERT(cl_regs_abort_refused_waiting, abort_refused |-> abort_waiting_q)
  `CL_ASSERT(cl_regs_inject_done_armed, (inject_done_i && !inject_fresh_q) |-> inject_q.armed)
  `CL_ASSERT(cl_regs_inject_arm_held,
             (inject_q.armed && !inject_done_i && !inject_missed_i && !inject_write) |=> $stable
             (inject_q))
  `CL_ASSERT(cl_regs_inject_missed_armed, inject_missed_i |-> (inject_o.armed && !inject_done_i))
  `CL_ASSERT(
      cl_regs_inject_arm_cleared,
      (inject_q.armed && inject_done_i && !inject_fresh_q && !inject_write) |=> !inject_q.armed)
  `CL_ASSERT(cl_regs_inject_in_range, 32'(inject_q.iter) <= CL_INJECT_ITER_MAX)
  `CL_ASSERT(cl_regs_irq_sticky_only, (irq_sticky_q & ~CL_IRQ_STICKY) == '0)
`ifndef CL_NO_ASSERT
  logic outputs_quiet;
  assign outputs_quiet = !(abort_req_valid_o || inject_o.armed || irq_o);
  `CL_ASSERT(cl_regs_local_quiet_before_live, !live_i |-> outputs_quiet)
`endif

endmodule
