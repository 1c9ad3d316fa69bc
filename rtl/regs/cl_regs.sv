// Register block
//
// The AXI4-Lite front end turns each transfer into one access, which we
// decode here and send to the rings, the tables, the error log, the counters
// or the local registers (configuration, control, interrupt, abort and error
// injection). The access ends when the unit that took it answers. A write
// refused by a range or ownership check sets its REG_ERROR bit and logs a
// REG_REFUSED entry, and the next access waits until that entry is in the FIFO.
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

    input logic [cl_job_pkg::CL_JOB_COUNT_BITS-1:0] active_jobs_i,
    input logic [cl_job_pkg::CL_JOB_COUNT_BITS-1:0] quarantined_i,
    input logic                                     idle_i,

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

  // Reset release
  logic                                   live_q;

  // Access from the front end
  logic                                   access_valid;
  cl_reg_access_t                         access;
  logic                                   access_ready;
  logic                                   access_done;
  cl_reg_data_t                           access_rdata;
  logic                                   access_error;
  cl_reg_addr_t                           word_addr;
  cl_reg_target_e                         target;
  cl_reg_target_e                         target_q;
  logic                                   local_valid;
  logic                                   local_write;

  // Unit answers
  logic                                   rings_done;
  cl_reg_data_t                           rings_rdata;
  logic                                   tables_done;
  cl_reg_data_t                           tables_rdata;
  logic                                   log_done;
  cl_reg_data_t                           log_rdata;
  logic                                   counters_done;
  cl_reg_data_t                           counters_rdata;
  logic                                   local_done_q;
  logic                                   local_error_q;
  cl_reg_data_t                           local_rdata_q;
  cl_reg_data_t                           local_rdata;

  // Interrupt causes from the counters
  logic                                   timeout_seen;
  logic                                   mem_uncorrected_seen;

  // Status from the units
  logic                                   desc_entry_refused;
  logic                                   desc_tail_refused;
  logic                                   cpl_head_refused;
  logic                                   llr_refused;
  logic                                   config_refused;
  logic                                   abort_refused;
  logic                                   cpl_written;
  logic                                   cpl_pending;
  logic                                   log_pending;

  // Refusal log entry
  logic           [CL_REG_ERROR_BITS-1:0] reg_error_set;
  logic                                   refusal_valid_q;
  logic                                   refusal_held_q;
  cl_log_t                                refusal_entry_q;
  logic                                   refusal_ready;
  logic           [       LogSources-1:0] log_valid_all;
  logic           [       LogSources-1:0] log_ready_all;
  cl_log_t        [       LogSources-1:0] log_all;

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

  assign access_ready = !refusal_valid_q && !refusal_held_q;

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
        CL_REG_ID, CL_REG_BUILD, CL_REG_RELEASE, CL_REG_CTRL, CL_REG_STATUS, CL_REG_IRQ_STATUS,
        CL_REG_IRQ_MASK, CL_REG_REG_ERROR, CL_REG_STAGING_BASE, CL_REG_ERASED_THRESHOLD,
        CL_REG_RETRY_LIMIT, CL_REG_ITER_LIMIT, CL_REG_STEPS, CL_REG_RESTART_LIMIT, CL_REG_WATCHDOG,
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
      .enable_i            (cfg_o.enable),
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

  // Local registers
  cl_regs_local u_local (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .live_i           (live_q),
      .write_i          (local_write),
      .addr_i           (word_addr),
      .wdata_i          (access.wdata),
      .rdata_o          (local_rdata),
      .config_refused_o (config_refused),
      .abort_refused_o  (abort_refused),
      .reg_error_set_i  (reg_error_set),
      .cpl_pending_i    (cpl_pending),
      .log_pending_i    (log_pending),
      .timeout_i        (timeout_seen),
      .mem_uncorrected_i(mem_uncorrected_seen),
      .active_jobs_i    (active_jobs_i),
      .quarantined_i    (quarantined_i),
      .idle_i           (idle_i),
      .cfg_o            (cfg_o),
      .abort_req_valid_o(abort_req_valid_o),
      .abort_req_ready_i(abort_req_ready_i),
      .abort_req_tag_o  (abort_req_tag_o),
      .inject_o         (inject_o),
      .inject_done_i    (inject_done_i),
      .inject_missed_i  (inject_missed_i),
      .irq_o            (irq_o)
  );

  // Refused writes, from every unit
  always_comb begin
    reg_error_set = '0;
    reg_error_set[CL_REG_ERROR_DESC_ENTRY_BIT] = desc_entry_refused;
    reg_error_set[CL_REG_ERROR_DESC_TAIL_BIT] = desc_tail_refused;
    reg_error_set[CL_REG_ERROR_CPL_HEAD_BIT] = cpl_head_refused;
    reg_error_set[CL_REG_ERROR_LLR_TABLE_BIT] = llr_refused;
    reg_error_set[CL_REG_ERROR_CONFIG_BIT] = config_refused;
    reg_error_set[CL_REG_ERROR_ABORT_BIT] = abort_refused;
  end

  // Refusal log entry
  //
  // The log copies the entry into its holding register and writes it to the
  // FIFO in a later cycle, the one in which ready is high while it is held.
  // The next access waits for that, so a read of ERRLOG_COUNT or ERRLOG_DATA
  // right after a refused write already sees the entry.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refusal_valid_q <= 1'b0;
      refusal_held_q  <= 1'b0;
      refusal_entry_q <= '0;
    end else begin
      if (refusal_ready) refusal_held_q <= refusal_valid_q;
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

  // Answer of the local registers, and of an access to no register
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

  `CL_ASSERT(cl_regs_one_answer, $onehot0({local_done_q, rings_done, tables_done, log_done,
                                           counters_done}))
  `CL_ASSERT(cl_regs_refusal_with_access, (reg_error_set != '0) |-> access_valid)
  `CL_ASSERT(cl_regs_refusal_not_lost, (reg_error_set != '0) |-> !refusal_valid_q)
  `CL_ASSERT(cl_regs_refusal_one_entry, !(refusal_valid_q && refusal_held_q))
  `CL_ASSERT_STABLE(cl_regs_desc_stable, desc_valid_o, desc_ready_i, desc_o)
  `CL_ASSERT_STABLE(cl_regs_hist_stable, hist_req_valid_o, hist_req_ready_i, {
                    hist_req_write_o, hist_req_group_o, hist_req_page_type_o, hist_req_entry_o})
`ifndef CL_NO_ASSERT
  logic outputs_quiet;
  assign outputs_quiet = !(desc_valid_o || cpl_ready_o || hist_req_valid_o || (log_ready_o != '0)
                           || abort_req_valid_o || inject_o.armed || irq_o);
  `CL_ASSERT(cl_regs_quiet_before_live, !live_q |-> outputs_quiet)
`endif

endmodule
