// Register block
//
// The AXI4-Lite front end turns each transfer into one access, which we
// decode here and send to the rings, the tables, the error log, the counters
// or the local registers (configuration, control, interrupt, abort and error
// injection). The access ends when the unit that took it answers. A write
// refused by a range or ownership check sets its REG_ERROR bit and logs a
// REG_REFUSED entry, and the next access waits until the log has taken that
// entry.
`include "cl_assert.svh"

module cl_regs
  import cl_pkg::*;
  import cl_reg_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input  logic        s_axil_awvalid_i,
  output logic        s_axil_awready_o,
  input  logic [15:0] s_axil_awaddr_i,
  input  logic [ 2:0] s_axil_awprot_i,
  input  logic        s_axil_wvalid_i,
  output logic        s_axil_wready_o,
  input  logic [31:0] s_axil_wdata_i,
  input  logic [ 3:0] s_axil_wstrb_i,
  output logic        s_axil_bvalid_o,
  input  logic        s_axil_bready_i,
  output logic [ 1:0] s_axil_bresp_o,
  input  logic        s_axil_arvalid_i,
  output logic        s_axil_arready_o,
  input  logic [15:0] s_axil_araddr_i,
  input  logic [ 2:0] s_axil_arprot_i,
  output logic        s_axil_rvalid_o,
  input  logic        s_axil_rready_i,
  output logic [31:0] s_axil_rdata_o,
  output logic [ 1:0] s_axil_rresp_o,

  output cl_cfg_t cfg_o,

  output logic     desc_valid_o,
  input  logic     desc_ready_i,
  output cl_desc_t desc_o,

  input  logic    cpl_valid_i,
  output logic    cpl_ready_o,
  input  cl_cpl_t cpl_i,

  input  logic                retry_rd_en_i,
  input  cl_page_type_e       retry_rd_page_type_i,
  input  logic          [4:0] retry_rd_entry_i,
  output cl_offsets_t         retry_rd_offsets_o,

  input  logic                llr_rd_en_i,
  input  cl_die_t             llr_rd_die_i,
  input  cl_page_type_e       llr_rd_page_type_i,
  input  cl_llr_mode_e        llr_rd_mode_i,
  output cl_llr_t       [7:0] llr_rd_table_o,

  output logic                hist_req_valid_o,
  input  logic                hist_req_ready_i,
  output logic                hist_req_write_o,
  output logic          [7:0] hist_req_group_o,
  output cl_page_type_e       hist_req_page_type_o,
  output logic          [4:0] hist_req_entry_o,
  input  logic                hist_rsp_valid_i,
  input  logic          [4:0] hist_rsp_entry_i,

  input  logic    [CL_LOG_SOURCES-1:0] log_valid_i,
  output logic    [CL_LOG_SOURCES-1:0] log_ready_o,
  input  cl_log_t [CL_LOG_SOURCES-1:0] log_i,

  input logic [6:0] active_jobs_i,
  input logic [6:0] quarantined_i,
  input logic       idle_i,

  input logic                  miscorrection_i,
  input logic                  sense_error_i,
  input logic                  axi_error_i,
  input logic [CL_ENGINES-1:0] decode_done_i,
  input logic [CL_ENGINES-1:0] stall_i,

  output logic                         abort_req_valid_o,
  input  logic                         abort_req_ready_i,
  output logic [CL_ABORT_TAG_BITS-1:0] abort_req_tag_o,

  output cl_inject_t inject_o,
  input  logic       inject_done_i,
  input  logic       inject_missed_i,

  input cl_mem_events_t mem_corrected_i,
  input cl_mem_events_t mem_uncorrected_i,

  output logic irq_o
);

  localparam int unsigned LogSources = CL_LOG_SOURCES + 1;
  localparam cl_reg_data_t LengthReset = CL_REG_RETRY_LENGTH_RESET;

  // Reset release
  logic                                                                    live_q;

  // Access from the front end
  logic                                                                    access_valid;
  cl_reg_access_t                                                          access;
  logic                                                                    access_ready;
  logic                                                                    access_done;
  cl_reg_data_t                                                            access_rdata;
  logic                                                                    access_error;
  cl_reg_addr_t                                                            word_addr;
  cl_reg_target_e                                                          target;
  cl_reg_target_e                                                          target_q;
  logic                                                                    local_valid;
  logic                                                                    local_write;

  // Unit answers
  logic                                                                    rings_done;
  cl_reg_data_t                                                            rings_rdata;
  logic                                                                    tables_done;
  cl_reg_data_t                                                            tables_rdata;
  logic                                                                    log_done;
  cl_reg_data_t                                                            log_rdata;
  logic                                                                    counters_done;
  cl_reg_data_t                                                            counters_rdata;
  logic                                                                    local_done_q;
  logic                                                                    local_error_q;
  cl_reg_data_t                                                            local_rdata_q;
  cl_reg_data_t                                                            local_rdata;

  // Control and configuration
  logic                                                                    enable_q;
  logic           [             CL_IRQ_BITS-1:0]                           irq_mask_q;
  logic           [             CL_IRQ_BITS-1:0]                           irq_status;
  logic           [             CL_IRQ_BITS-1:0]                           irq_sticky_q;
  logic           [             CL_IRQ_BITS-1:0]                           irq_set;
  logic           [             CL_IRQ_BITS-1:0]                           irq_clear;
  logic                                                                    irq_q;
  logic           [       CL_REG_ERROR_BITS-1:0]                           reg_error_q;
  logic           [       CL_REG_ERROR_BITS-1:0]                           reg_error_set;
  logic           [      31:CL_STAGING_BASE_LSB]                           staging_base_q;
  logic           [CL_ERASED_THRESHOLD_BITS-1:0]                           erased_threshold_q;
  logic           [     CL_RETRY_LIMIT_BITS-1:0]                           retry_limit_q;
  cl_iter_t                                                                iter_limit_q;
  logic           [       CL_STEP_SIZE_BITS-1:0]                           soft_step_q;
  logic           [       CL_STEP_SIZE_BITS-1:0]                           sweep_step_q;
  logic           [   CL_RESTART_LIMIT_BITS-1:0]                           restart_limit_q;
  logic           [        CL_WATCHDOG_BITS-1:0]                           watchdog_q;
  logic           [           CL_PAGE_TYPES-1:0][CL_RETRY_LENGTH_BITS-1:0] retry_length_q;

  logic           [     CL_RETRY_LIMIT_BITS-1:0]                           retry_limit_new;
  cl_iter_t                                                                iter_limit_new;
  logic           [           CL_PAGE_TYPES-1:0][CL_RETRY_LENGTH_BITS-1:0] retry_length_new;
  logic                                                                    retry_limit_ok;
  logic                                                                    iter_limit_ok;
  logic                                                                    retry_length_ok;
  logic                                                                    config_refused;

  // Abort request
  logic                                                                    abort_write;
  logic                                                                    abort_refused;
  logic                                                                    abort_waiting_q;
  logic           [       CL_ABORT_TAG_BITS-1:0]                           abort_tag_q;

  // Error injection
  logic                                                                    inject_write;
  cl_inject_t                                                              inject_new;
  logic                                                                    inject_ok;
  cl_inject_t                                                              inject_q;
  logic                                                                    inject_applied;
  logic                                                                    inject_missed_q;
  logic                                                                    inject_fresh_q;

  // Interrupt causes from the counters
  logic                                                                    timeout_seen;
  logic                                                                    mem_uncorrected_seen;

  // Status from the units
  logic                                                                    desc_entry_refused;
  logic                                                                    desc_tail_refused;
  logic                                                                    cpl_head_refused;
  logic                                                                    llr_refused;
  logic                                                                    cpl_written;
  logic                                                                    cpl_pending;
  logic                                                                    log_pending;

  // Refusal log entry
  logic                                                                    refusal_valid_q;
  cl_log_t                                                                 refusal_entry_q;
  logic                                                                    refusal_ready;
  logic           [              LogSources-1:0]                           log_valid_all;
  logic           [              LogSources-1:0]                           log_ready_all;
  cl_log_t        [              LogSources-1:0]                           log_all;

  // No transfer is accepted in the first cycle after reset release
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  cl_regs_axil u_axil (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .live_i          (live_q),
    .s_axil_awvalid_i(s_axil_awvalid_i),
    .s_axil_awready_o(s_axil_awready_o),
    .s_axil_awaddr_i (s_axil_awaddr_i),
    .s_axil_awprot_i (s_axil_awprot_i),
    .s_axil_wvalid_i (s_axil_wvalid_i),
    .s_axil_wready_o (s_axil_wready_o),
    .s_axil_wdata_i  (s_axil_wdata_i),
    .s_axil_wstrb_i  (s_axil_wstrb_i),
    .s_axil_bvalid_o (s_axil_bvalid_o),
    .s_axil_bready_i (s_axil_bready_i),
    .s_axil_bresp_o  (s_axil_bresp_o),
    .s_axil_arvalid_i(s_axil_arvalid_i),
    .s_axil_arready_o(s_axil_arready_o),
    .s_axil_araddr_i (s_axil_araddr_i),
    .s_axil_arprot_i (s_axil_arprot_i),
    .s_axil_rvalid_o (s_axil_rvalid_o),
    .s_axil_rready_i (s_axil_rready_i),
    .s_axil_rdata_o  (s_axil_rdata_o),
    .s_axil_rresp_o  (s_axil_rresp_o),
    .access_ready_i  (access_ready),
    .access_valid_o  (access_valid),
    .access_o        (access),
    .access_done_i   (access_done),
    .access_rdata_i  (access_rdata),
    .access_error_i  (access_error)
  );

  assign access_ready = !refusal_valid_q;

  // Address decode
  assign word_addr = {access.addr[CL_REG_ADDR_BITS-1:2], 2'b00};

  function automatic logic in_window(cl_reg_addr_t addr, cl_reg_addr_t base, int unsigned bytes);
    return (addr >= base) && (32'(addr) < 32'(base) + bytes);
  endfunction

  always_comb begin
    target = CL_REG_TARGET_NONE;
    if (in_window(
            word_addr, CL_REG_DESC_RING, CL_REG_RING_BYTES
        ) || in_window(
            word_addr, CL_REG_CPL_RING, CL_REG_RING_BYTES
        )) begin
      target = CL_REG_TARGET_RINGS;
    end else if (in_window(
            word_addr, CL_REG_RETRY_TABLE, CL_REG_RETRY_TABLE_BYTES
        ) || in_window(
            word_addr, CL_REG_LLR_TABLE, CL_REG_LLR_TABLE_BYTES
        ) || in_window(
            word_addr, CL_REG_HISTORY, CL_REG_HISTORY_BYTES
        )) begin
      target = CL_REG_TARGET_TABLES;
    end else begin
      case (word_addr)
        CL_REG_DESC_HEAD, CL_REG_DESC_TAIL, CL_REG_CPL_HEAD, CL_REG_CPL_TAIL:
        target = CL_REG_TARGET_RINGS;
        CL_REG_ERRLOG_COUNT, CL_REG_ERRLOG_DATA: target = CL_REG_TARGET_LOG;
        CL_REG_JOBS_DONE, CL_REG_MISCORRECTIONS, CL_REG_SENSE_ERRORS, CL_REG_AXI_ERRORS,
        CL_REG_DECODES, CL_REG_STALL_CYCLES, CL_REG_TIMEOUTS, CL_REG_ABORTS,
        CL_REG_CORRECTED_BITS, CL_REG_RESTARTS:
        target = CL_REG_TARGET_COUNTERS;
        CL_REG_ID, CL_REG_BUILD, CL_REG_CTRL, CL_REG_STATUS, CL_REG_IRQ_STATUS, CL_REG_IRQ_MASK,
        CL_REG_REG_ERROR, CL_REG_STAGING_BASE, CL_REG_ERASED_THRESHOLD, CL_REG_RETRY_LIMIT,
        CL_REG_ITER_LIMIT, CL_REG_STEPS, CL_REG_RESTART_LIMIT, CL_REG_WATCHDOG,
        CL_REG_RETRY_LENGTH, CL_REG_ABORT, CL_REG_ERR_INJECT:
        target = CL_REG_TARGET_LOCAL;
        default: target = CL_REG_TARGET_NONE;
      endcase
      if (in_window(
              word_addr, CL_REG_DELIVERED_STEP, 4 * CL_STEPS
          ) || in_window(
              word_addr, CL_REG_MEM_CORRECTED, 4 * CL_MEMS
          ) || in_window(
              word_addr, CL_REG_MEM_UNCORRECTED, 4 * CL_MEMS
          )) begin
        target = CL_REG_TARGET_COUNTERS;
      end
    end

    // A partial write changes nothing
    if (access.write && !access.full_word) target = CL_REG_TARGET_NONE;
  end

  assign local_valid = access_valid
                       && ((target == CL_REG_TARGET_LOCAL) || (target == CL_REG_TARGET_NONE));
  assign local_write = access_valid && access.write && (target == CL_REG_TARGET_LOCAL);

  // Units
  cl_regs_rings u_rings (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .live_i              (live_q),
    .enable_i            (enable_q),
    .access_valid_i      (access_valid && (target == CL_REG_TARGET_RINGS)),
    .access_i            (access),
    .access_done_o       (rings_done),
    .access_rdata_o      (rings_rdata),
    .desc_entry_refused_o(desc_entry_refused),
    .desc_tail_refused_o (desc_tail_refused),
    .cpl_head_refused_o  (cpl_head_refused),
    .desc_valid_o        (desc_valid_o),
    .desc_ready_i        (desc_ready_i),
    .desc_o              (desc_o),
    .cpl_valid_i         (cpl_valid_i),
    .cpl_ready_o         (cpl_ready_o),
    .cpl_i               (cpl_i),
    .cpl_written_o       (cpl_written),
    .cpl_pending_o       (cpl_pending)
  );

  cl_regs_counters u_counters (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .access_valid_i   (access_valid && (target == CL_REG_TARGET_COUNTERS)),
    .access_i         (access),
    .access_done_o    (counters_done),
    .access_rdata_o   (counters_rdata),
    .cpl_written_i    (cpl_written),
    .cpl_i            (cpl_i),
    .miscorrection_i  (miscorrection_i),
    .sense_error_i    (sense_error_i),
    .axi_error_i      (axi_error_i),
    .decode_done_i    (decode_done_i),
    .stall_i          (stall_i),
    .mem_corrected_i  (mem_corrected_i),
    .mem_uncorrected_i(mem_uncorrected_i),
    .timeout_o        (timeout_seen),
    .mem_uncorrected_o(mem_uncorrected_seen)
  );

  cl_regs_tables u_tables (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .access_valid_i      (access_valid && (target == CL_REG_TARGET_TABLES)),
    .access_i            (access),
    .access_done_o       (tables_done),
    .access_rdata_o      (tables_rdata),
    .llr_refused_o       (llr_refused),
    .retry_rd_en_i       (retry_rd_en_i),
    .retry_rd_page_type_i(retry_rd_page_type_i),
    .retry_rd_entry_i    (retry_rd_entry_i),
    .retry_rd_offsets_o  (retry_rd_offsets_o),
    .llr_rd_en_i         (llr_rd_en_i),
    .llr_rd_die_i        (llr_rd_die_i),
    .llr_rd_page_type_i  (llr_rd_page_type_i),
    .llr_rd_mode_i       (llr_rd_mode_i),
    .llr_rd_table_o      (llr_rd_table_o),
    .hist_req_valid_o    (hist_req_valid_o),
    .hist_req_ready_i    (hist_req_ready_i),
    .hist_req_write_o    (hist_req_write_o),
    .hist_req_group_o    (hist_req_group_o),
    .hist_req_page_type_o(hist_req_page_type_o),
    .hist_req_entry_o    (hist_req_entry_o),
    .hist_rsp_valid_i    (hist_rsp_valid_i),
    .hist_rsp_entry_i    (hist_rsp_entry_i)
  );

  // Register refusals are logged after the sources of the other units
  assign log_valid_all = {refusal_valid_q, log_valid_i};
  assign log_all[CL_LOG_SOURCES-1:0] = log_i;
  assign log_all[CL_LOG_SOURCES] = refusal_entry_q;
  assign log_ready_o = log_ready_all[CL_LOG_SOURCES-1:0];
  assign refusal_ready = log_ready_all[CL_LOG_SOURCES];

  cl_regs_log #(
    .SOURCES(LogSources)
  ) u_log (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .live_i        (live_q),
    .access_valid_i(access_valid && (target == CL_REG_TARGET_LOG)),
    .access_i      (access),
    .access_done_o (log_done),
    .access_rdata_o(log_rdata),
    .log_valid_i   (log_valid_all),
    .log_ready_o   (log_ready_all),
    .log_i         (log_all),
    .log_pending_o (log_pending)
  );

  // Configuration range checks, each write is taken or refused whole
  assign retry_limit_new = access.wdata[CL_RETRY_LIMIT_BITS-1:0];
  assign iter_limit_new  = access.wdata[CL_ITER_BITS-1:0];
  function automatic logic in_range(int unsigned value, int unsigned low, int unsigned high);
    return (value >= low) && (value <= high);
  endfunction

  assign retry_limit_ok = in_range(32'(retry_limit_new), CL_RETRY_LIMIT_MIN, CL_RETRY_LIMIT_MAX);
  assign iter_limit_ok  = in_range(32'(iter_limit_new), CL_ITER_LIMIT_MIN, CL_ITER_LIMIT_MAX);

  always_comb begin
    retry_length_ok = 1'b1;
    for (int unsigned t = 0; t < CL_PAGE_TYPES; t++) begin
      retry_length_new[t] = access.wdata[t*CL_RETRY_LENGTH_STRIDE+:CL_RETRY_LENGTH_BITS];
      if (!in_range(32'(retry_length_new[t]), CL_RETRY_LENGTH_MIN, CL_RETRY_LENGTH_MAX)) begin
        retry_length_ok = 1'b0;
      end
    end
  end

  always_comb begin
    config_refused = 1'b0;
    if (local_write) begin
      case (word_addr)
        CL_REG_RETRY_LIMIT: config_refused = !retry_limit_ok;
        CL_REG_ITER_LIMIT: config_refused = !iter_limit_ok;
        CL_REG_RETRY_LENGTH: config_refused = !retry_length_ok;
        CL_REG_ERR_INJECT: config_refused = !inject_ok;
        default: config_refused = 1'b0;
      endcase
    end
  end

  always_comb begin
    reg_error_set = '0;
    reg_error_set[CL_REG_ERROR_DESC_ENTRY_BIT] = desc_entry_refused;
    reg_error_set[CL_REG_ERROR_DESC_TAIL_BIT] = desc_tail_refused;
    reg_error_set[CL_REG_ERROR_CPL_HEAD_BIT] = cpl_head_refused;
    reg_error_set[CL_REG_ERROR_LLR_TABLE_BIT] = llr_refused;
    reg_error_set[CL_REG_ERROR_CONFIG_BIT] = config_refused;
    reg_error_set[CL_REG_ERROR_ABORT_BIT] = abort_refused;
  end

  // Abort request, one waits at a time and a write while it waits is
  // refused, even in the cycle cl_sched takes it
  assign abort_write   = local_write && (word_addr == CL_REG_ABORT);
  assign abort_refused = abort_write && abort_waiting_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_waiting_q <= 1'b0;
      abort_tag_q <= '0;
    end else begin
      if (abort_write && !abort_waiting_q) begin
        abort_waiting_q <= 1'b1;
        abort_tag_q <= access.wdata[CL_ABORT_TAG_BITS-1:0];
      end else if (abort_req_ready_i) begin
        abort_waiting_q <= 1'b0;
      end
    end
  end

  assign abort_req_valid_o = abort_waiting_q;
  assign abort_req_tag_o = abort_tag_q;

  // Error injection. A write replaces the request whole, and when it comes
  // in the cycle the old request is applied the new one stays armed.
  assign inject_write = local_write && (word_addr == CL_REG_ERR_INJECT);
  assign inject_new = '{
          armed: access.wdata[CL_INJECT_ARM_BIT],
          mem: cl_mem_e'(access.wdata[CL_INJECT_MEM_LSB+:CL_INJECT_MEM_BITS]),
          engine: access.wdata[CL_INJECT_ENGINE_BIT],
          double_bit: access.wdata[CL_INJECT_DOUBLE_BIT],
          at_iter: access.wdata[CL_INJECT_AT_ITER_BIT],
          iter: access.wdata[CL_INJECT_ITER_LSB+:CL_ITER_BITS]
      };
  assign inject_ok = (32'(inject_new.iter) <= CL_INJECT_ITER_MAX)
                     && (CL_XOR_EN || (inject_new.mem != CL_MEM_XOR));
  assign inject_applied = inject_done_i && inject_q.armed;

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
      end else if (inject_done_i) begin
        inject_q.armed <= 1'b0;
      end else if (inject_missed_i && inject_q.armed) begin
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
    irq_set[CL_IRQ_TIMEOUT_BIT] = timeout_seen;
    irq_set[CL_IRQ_MEMORY_BIT] = mem_uncorrected_seen;
    irq_set[CL_IRQ_INJECTED_BIT] = inject_applied;
    irq_clear = '0;
    if (local_write && (word_addr == CL_REG_IRQ_STATUS)) begin
      irq_clear = access.wdata[CL_IRQ_BITS-1:0] & CL_IRQ_STICKY;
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
    irq_status[CL_IRQ_CPL_BIT] = cpl_pending;
    irq_status[CL_IRQ_ERRLOG_BIT] = log_pending;
    irq_status[CL_IRQ_REG_ERROR_BIT] = (reg_error_q != '0);
  end

  // Local registers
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
      if (local_write) begin
        case (word_addr)
          CL_REG_CTRL: enable_q <= access.wdata[CL_CTRL_ENABLE_BIT];
          CL_REG_IRQ_MASK: irq_mask_q <= access.wdata[CL_IRQ_BITS-1:0];
          CL_REG_STAGING_BASE: staging_base_q <= access.wdata[31:CL_STAGING_BASE_LSB];
          CL_REG_ERASED_THRESHOLD: erased_threshold_q <= access.wdata[CL_ERASED_THRESHOLD_BITS-1:0];
          CL_REG_RETRY_LIMIT: if (retry_limit_ok) retry_limit_q <= retry_limit_new;
          CL_REG_ITER_LIMIT: if (iter_limit_ok) iter_limit_q <= iter_limit_new;
          CL_REG_STEPS: begin
            soft_step_q  <= access.wdata[CL_STEPS_SOFT_LSB+:CL_STEP_SIZE_BITS];
            sweep_step_q <= access.wdata[CL_STEPS_SWEEP_LSB+:CL_STEP_SIZE_BITS];
          end
          CL_REG_RESTART_LIMIT: restart_limit_q <= access.wdata[CL_RESTART_LIMIT_BITS-1:0];
          CL_REG_WATCHDOG: watchdog_q <= access.wdata[CL_WATCHDOG_BITS-1:0];
          CL_REG_RETRY_LENGTH: if (retry_length_ok) retry_length_q <= retry_length_new;
          default: ;
        endcase
      end

      // A new refusal wins over a clear in the same cycle
      if (local_write && (word_addr == CL_REG_REG_ERROR)) begin
        reg_error_q <= (reg_error_q & ~access.wdata[CL_REG_ERROR_BITS-1:0]) | reg_error_set;
      end else begin
        reg_error_q <= reg_error_q | reg_error_set;
      end
    end
  end

  // Refusal log entry
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refusal_valid_q <= 1'b0;
      refusal_entry_q <= '0;
    end else begin
      if (reg_error_set != '0) begin
        refusal_valid_q <= 1'b1;
        refusal_entry_q <= '{
            info: $bits(refusal_entry_q.info)'(access.addr),
            gen: '0,
            job: '0,
            code: CL_LOG_REG_REFUSED
        };
      end else if (refusal_ready) begin
        refusal_valid_q <= 1'b0;
      end
    end
  end

  // Local reads
  always_comb begin
    local_rdata = '0;
    case (word_addr)
      CL_REG_ID: local_rdata = CL_REG_ID_VALUE;
      CL_REG_BUILD: begin
        local_rdata[CL_BUILD_Z_LSB+:CL_BUILD_Z_BITS] = CL_BUILD_Z_BITS'(cl_code_pkg::CL_Z);
        local_rdata[CL_BUILD_XOR_BIT] = CL_XOR_EN;
        local_rdata[CL_BUILD_HISTORY_BIT] = CL_HISTORY_EN;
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      local_done_q <= 1'b0;
      local_error_q <= 1'b0;
      local_rdata_q <= '0;
      target_q <= CL_REG_TARGET_NONE;
    end else begin
      local_done_q <= local_valid;
      if (access_valid) begin
        target_q <= target;
        local_error_q <= (target == CL_REG_TARGET_NONE);
        local_rdata_q <= (target == CL_REG_TARGET_LOCAL) ? local_rdata : '0;
      end
    end
  end

  // Answer of the unit that took the access
  assign access_done  = local_done_q || rings_done || tables_done || log_done || counters_done;
  assign access_error = local_done_q && local_error_q;

  always_comb begin
    case (target_q)
      CL_REG_TARGET_RINGS: access_rdata = rings_rdata;
      CL_REG_TARGET_TABLES: access_rdata = tables_rdata;
      CL_REG_TARGET_LOG: access_rdata = log_rdata;
      CL_REG_TARGET_COUNTERS: access_rdata = counters_rdata;
      CL_REG_TARGET_LOCAL, CL_REG_TARGET_NONE: access_rdata = local_rdata_q;
      default: access_rdata = local_rdata_q;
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
      irq_q <= live_q && ((irq_status & irq_mask_q) != '0);
    end
  end

  assign irq_o = irq_q;

  `CL_ASSERT(cl_regs_one_answer, $onehot0({local_done_q, rings_done, tables_done, log_done,
                                           counters_done}))
  `CL_ASSERT(cl_regs_refusal_with_access, (reg_error_set != '0) |-> access_valid)
  `CL_ASSERT(cl_regs_refusal_not_lost, (reg_error_set != '0) |-> !refusal_valid_q)
  `CL_ASSERT(cl_regs_retry_limit_range, in_range(32'(retry_limit_q), CL_RETRY_LIMIT_MIN,
                                                 CL_RETRY_LIMIT_MAX))
  `CL_ASSERT(cl_regs_iter_limit_range, in_range(32'(iter_limit_q), CL_ITER_LIMIT_MIN,
                                                CL_ITER_LIMIT_MAX))
  `CL_ASSERT_STABLE(cl_regs_desc_stable, desc_valid_o, desc_ready_i, desc_o)
  `CL_ASSERT_STABLE(cl_regs_abort_held, abort_req_valid_o, abort_req_ready_i, abort_req_tag_o)
  `CL_ASSERT(cl_regs_abort_refused_waiting, abort_refused |-> abort_waiting_q)
  `CL_ASSERT(cl_regs_inject_done_armed, inject_done_i |-> inject_q.armed)
  `CL_ASSERT(cl_regs_inject_arm_held,
             (inject_q.armed && !inject_done_i && !inject_missed_i && !inject_write) |=> $stable
             (inject_q))
  `CL_ASSERT(cl_regs_inject_missed_armed, inject_missed_i |-> (inject_o.armed && !inject_done_i))
  `CL_ASSERT(cl_regs_inject_arm_cleared,
             (inject_q.armed && inject_done_i && !inject_write) |=> !inject_q.armed)
  `CL_ASSERT(cl_regs_inject_in_range, 32'(inject_q.iter) <= CL_INJECT_ITER_MAX)
  `CL_ASSERT(cl_regs_irq_sticky_only, (irq_sticky_q & ~CL_IRQ_STICKY) == '0)
  `CL_ASSERT_STABLE(cl_regs_hist_stable, hist_req_valid_o, hist_req_ready_i, {
                    hist_req_write_o, hist_req_group_o, hist_req_page_type_o, hist_req_entry_o})
`ifndef CL_NO_ASSERT
  logic outputs_quiet;
  assign outputs_quiet = !(desc_valid_o || cpl_ready_o || hist_req_valid_o || (log_ready_o != '0)
                           || abort_req_valid_o || inject_o.armed || irq_o);
  `CL_ASSERT(cl_regs_quiet_before_live, !live_q |-> outputs_quiet)
`endif

endmodule
