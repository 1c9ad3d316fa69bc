// Carlingford-LDPC read-recovery and soft-decoding block. Software posts
// descriptors for codewords the inline decoders failed, and every job walks
// the recovery ladder on two layered min-sum engines until a codeword with a
// zero syndrome and a matching CRC is delivered or every step has failed.
// This level only connects the units; all state lives below it.
`include "cl_assert.svh"

module cl_top
  import cl_pkg::*;
  import cl_code_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // AXI4-Lite subordinate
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

    // AXI4 manager
    output logic                        m_axi_awvalid_o,
    input  logic                        m_axi_awready_i,
    output logic [  CL_AXI_ID_BITS-1:0] m_axi_awid_o,
    output logic [CL_AXI_ADDR_BITS-1:0] m_axi_awaddr_o,
    output logic [                 7:0] m_axi_awlen_o,
    output logic [                 2:0] m_axi_awsize_o,
    output logic [                 1:0] m_axi_awburst_o,
    output logic [                 3:0] m_axi_awcache_o,
    output logic [                 2:0] m_axi_awprot_o,
    output logic                        m_axi_wvalid_o,
    input  logic                        m_axi_wready_i,
    output logic [CL_AXI_DATA_BITS-1:0] m_axi_wdata_o,
    output logic [CL_AXI_STRB_BITS-1:0] m_axi_wstrb_o,
    output logic                        m_axi_wlast_o,
    input  logic                        m_axi_bvalid_i,
    output logic                        m_axi_bready_o,
    input  logic [  CL_AXI_ID_BITS-1:0] m_axi_bid_i,
    input  logic [                 1:0] m_axi_bresp_i,
    output logic                        m_axi_arvalid_o,
    input  logic                        m_axi_arready_i,
    output logic [  CL_AXI_ID_BITS-1:0] m_axi_arid_o,
    output logic [CL_AXI_ADDR_BITS-1:0] m_axi_araddr_o,
    output logic [                 7:0] m_axi_arlen_o,
    output logic [                 2:0] m_axi_arsize_o,
    output logic [                 1:0] m_axi_arburst_o,
    output logic [                 3:0] m_axi_arcache_o,
    output logic [                 2:0] m_axi_arprot_o,
    input  logic                        m_axi_rvalid_i,
    output logic                        m_axi_rready_o,
    input  logic [  CL_AXI_ID_BITS-1:0] m_axi_rid_i,
    input  logic [CL_AXI_DATA_BITS-1:0] m_axi_rdata_i,
    input  logic [                 1:0] m_axi_rresp_i,
    input  logic                        m_axi_rlast_i,

    // Sense requests
    output logic          sense_req_valid_o,
    input  logic          sense_req_ready_i,
    output cl_sense_req_t sense_req_o,

    // Sense data
    input  logic                                    sense_tvalid_i,
    output logic                                    sense_tready_o,
    input  logic           [CL_SENSE_DATA_BITS-1:0] sense_tdata_i,
    input  logic                                    sense_tlast_i,
    input  cl_sense_user_t                          sense_tuser_i,

    output logic irq_o
);

  logic rst_sync_n;

  cl_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_sync_n)
  );

  // Ports accept nothing until the cycle after the synchronized release. The
  // gate sits on both halves of every inbound handshake so no unit sees a
  // transfer the port did not make.
  logic port_enable_q;

  always_ff @(posedge clk_i or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      port_enable_q <= 1'b0;
    end else begin
      port_enable_q <= 1'b1;
    end
  end

  logic axil_awvalid;
  logic axil_awready;
  logic axil_wvalid;
  logic axil_wready;
  logic axil_arvalid;
  logic axil_arready;
  logic sense_tvalid;
  logic sense_tready;
  logic axi_bvalid;
  logic axi_bready;
  logic axi_rvalid;
  logic axi_rready;

  assign axil_awvalid = s_axil_awvalid_i && port_enable_q;
  assign s_axil_awready_o = axil_awready && port_enable_q;
  assign axil_wvalid = s_axil_wvalid_i && port_enable_q;
  assign s_axil_wready_o = axil_wready && port_enable_q;
  assign axil_arvalid = s_axil_arvalid_i && port_enable_q;
  assign s_axil_arready_o = axil_arready && port_enable_q;
  assign sense_tvalid = sense_tvalid_i && port_enable_q;
  assign sense_tready_o = sense_tready && port_enable_q;
  assign axi_bvalid = m_axi_bvalid_i && port_enable_q;
  assign m_axi_bready_o = axi_bready && port_enable_q;
  assign axi_rvalid = m_axi_rvalid_i && port_enable_q;
  assign m_axi_rready_o = axi_rready && port_enable_q;

  // Configuration and tables
  cl_cfg_t cfg;
  logic retry_rd_en;
  cl_page_type_e retry_rd_page_type;
  logic [CL_RETRY_INDEX_BITS-1:0] retry_rd_entry;
  cl_offsets_t retry_rd_offsets;
  logic llr_rd_en;
  cl_die_t llr_rd_die;
  cl_page_type_e llr_rd_page_type;
  cl_llr_mode_e llr_rd_mode;
  cl_llr_t [CL_SOFT_INDICES-1:0] llr_rd_table;
  logic hist_req_valid;
  logic hist_req_ready;
  logic hist_req_write;
  logic [CL_GROUP_BITS-1:0] hist_req_group;
  cl_page_type_e hist_req_page_type;
  logic [CL_RETRY_INDEX_BITS-1:0] hist_req_entry;
  logic hist_rsp_valid;
  logic [CL_RETRY_INDEX_BITS-1:0] hist_rsp_entry;

  // Jobs
  logic desc_valid;
  logic desc_ready;
  cl_desc_t desc;
  logic cpl_valid;
  logic cpl_ready;
  cl_cpl_t cpl;
  logic [cl_job_pkg::CL_JOB_COUNT_BITS-1:0] active_jobs;
  logic [cl_job_pkg::CL_JOB_COUNT_BITS-1:0] quarantined;
  logic idle;

  // Senses
  logic sense_cmd_valid;
  logic sense_cmd_ready;
  cl_sense_cmd_t sense_cmd;
  logic sense_done_valid;
  logic sense_done_ready;
  cl_sense_done_t sense_done;
  logic slot_free_valid;
  logic slot_free_ready;
  cl_slot_free_t slot_free;
  logic hist_upd_valid;
  logic hist_upd_ready;
  cl_hist_update_t hist_upd;

  // Valley search and soft slots
  logic valley_req_valid;
  logic valley_req_ready;
  cl_valley_req_t valley_req;
  logic valley_rsp_valid;
  logic valley_rsp_ready;
  cl_valley_rsp_t valley_rsp;
  logic soft_claim_valid;
  cl_soft_claim_t soft_claim;
  logic soft_release_valid;
  cl_soft_slot_t soft_release;
  cl_soft_valid_t [CL_SOFT_SLOTS-1:0] soft_valid;
  logic tap_valid;
  logic soft_tap_ready;
  cl_sense_tap_t tap;
  logic count_valid;
  cl_vref_count_t count;

  // Decodes
  logic dec_req_valid;
  logic dec_req_ready;
  cl_dec_req_t dec_req;
  logic dmem_evt_valid;
  logic dmem_evt_ready;
  cl_dmem_evt_t dmem_evt;
  logic load_valid;
  logic load_ready;
  cl_load_cmd_t load;
  logic bank_wr_valid;
  cl_bank_write_t bank_wr;
  logic load_done_valid;
  logic load_done_ready;
  cl_load_done_t load_done;
  logic bank_release_valid;
  cl_bank_t bank_release;
  logic post_result_valid;
  logic post_result_ready;
  cl_post_result_t post_result;

  // Engines
  logic [CL_ENGINES-1:0] eng_start_valid;
  logic [CL_ENGINES-1:0] eng_start_ready;
  cl_eng_start_t [CL_ENGINES-1:0] eng_start;
  logic [CL_ENGINES-1:0] eng_llr_rd_en;
  logic [CL_ENGINES-1:0] eng_llr_rd_bank;
  cl_column_t [CL_ENGINES-1:0] eng_llr_rd_column;
  logic [CL_ENGINES-1:0][CL_Z*CL_LLR_BITS-1:0] eng_llr_rd_data;
  logic [CL_ENGINES-1:0] eng_llr_rd_uncorrected;
  cl_ldpc_pkg::cl_emem_req_t [CL_ENGINES-1:0] emem_req;
  cl_ldpc_pkg::cl_emem_rsp_t [CL_ENGINES-1:0] emem_rsp;
  logic [CL_ENGINES-1:0] dec_out_valid;
  logic [CL_ENGINES-1:0] dec_out_ready;
  cl_dec_head_t [CL_ENGINES-1:0] dec_out_head;
  cl_dec_beat_t [CL_ENGINES-1:0] dec_out_beat;
  logic [CL_ENGINES-1:0] decode_done;
  logic [CL_ENGINES-1:0] stall;

  // Buffer clients
  logic [CL_RD_CLIENTS-1:0] rd_req_valid;
  logic [CL_RD_CLIENTS-1:0] rd_req_ready;
  cl_axi_req_t [CL_RD_CLIENTS-1:0] rd_req;
  logic [CL_RD_CLIENTS-1:0] rd_data_valid;
  logic [CL_RD_CLIENTS-1:0] rd_data_ready;
  cl_beat_t [CL_RD_CLIENTS-1:0] rd_data;
  logic [CL_RD_CLIENTS-1:0] rd_data_last;
  logic [CL_RD_CLIENTS-1:0] rd_data_error;
  logic [CL_WR_CLIENTS-1:0] wr_req_valid;
  logic [CL_WR_CLIENTS-1:0] wr_req_ready;
  cl_axi_req_t [CL_WR_CLIENTS-1:0] wr_req;
  logic [CL_WR_CLIENTS-1:0] wr_data_valid;
  logic [CL_WR_CLIENTS-1:0] wr_data_ready;
  cl_beat_t [CL_WR_CLIENTS-1:0] wr_data;
  logic [CL_WR_CLIENTS-1:0] wr_resp_valid;
  logic [CL_WR_CLIENTS-1:0] wr_resp_ready;
  logic [CL_WR_CLIENTS-1:0] wr_resp_error;
  logic axi_error;

  // Error log and counters
  logic [CL_LOG_SOURCES-1:0] log_valid;
  logic [CL_LOG_SOURCES-1:0] log_ready;
  cl_log_t [CL_LOG_SOURCES-1:0] log_entry;
  logic miscorrection;
  logic sense_error;

  // Abort
  logic abort_req_valid;
  logic abort_req_ready;
  logic [cl_reg_pkg::CL_ABORT_TAG_BITS-1:0] abort_req_tag;
  cl_abort_t abort;
  cl_abort_ack_t abort_ack;

  // Error injection and memory events
  cl_inject_t inject;
  logic dmem_inject_done;
  logic dmem_inject_missed;
  logic soft_inject_done;
  logic post_inject_done;
  logic xor_inject_done;
  cl_mem_events_t dmem_mem_corrected;
  cl_mem_events_t dmem_mem_uncorrected;
  cl_mem_events_t soft_mem_corrected;
  cl_mem_events_t soft_mem_uncorrected;
  cl_mem_events_t post_mem_corrected;
  cl_mem_events_t post_mem_uncorrected;
  cl_mem_events_t xor_mem_corrected;
  cl_mem_events_t xor_mem_uncorrected;

  // XOR rebuild
  logic xor_cmd_valid;
  logic xor_cmd_ready;
  cl_xor_cmd_t xor_cmd;
  logic xor_evt_valid;
  logic xor_evt_ready;
  cl_xor_evt_t xor_evt;
  logic xor_beat_valid;
  logic xor_beat_ready;
  cl_xor_beat_t xor_beat;
  logic rebuild_valid;
  logic rebuild_ready;
  cl_dec_head_t rebuild_head;
  cl_dec_beat_t rebuild_beat;
  logic rebuild_error;

  // cl_sense holds a soft-role tap until cl_soft takes it and passes every
  // other tap at once, so cl_soft sees soft roles only and cl_vref counts a
  // beat when cl_sense lets it go.
  logic tap_soft_role;
  logic soft_tap_valid;
  logic vref_tap_ready;

  assign tap_soft_role  = (tap.role >= CL_ROLE_SOFT_CENTER) && (tap.role <= CL_ROLE_SOFT_PLUS2);
  assign soft_tap_valid = tap_valid && tap_soft_role;
  assign vref_tap_ready = soft_tap_ready || !tap_soft_role;

  cl_regs u_regs (
      .clk_i(clk_i),
      .rst_ni(rst_sync_n),
      .s_axil_awvalid_i(axil_awvalid),
      .s_axil_awready_o(axil_awready),
      .s_axil_awaddr_i(s_axil_awaddr_i),
      .s_axil_awprot_i(s_axil_awprot_i),
      .s_axil_wvalid_i(axil_wvalid),
      .s_axil_wready_o(axil_wready),
      .s_axil_wdata_i(s_axil_wdata_i),
      .s_axil_wstrb_i(s_axil_wstrb_i),
      .s_axil_bvalid_o(s_axil_bvalid_o),
      .s_axil_bready_i(s_axil_bready_i),
      .s_axil_bresp_o(s_axil_bresp_o),
      .s_axil_arvalid_i(axil_arvalid),
      .s_axil_arready_o(axil_arready),
      .s_axil_araddr_i(s_axil_araddr_i),
      .s_axil_arprot_i(s_axil_arprot_i),
      .s_axil_rvalid_o(s_axil_rvalid_o),
      .s_axil_rready_i(s_axil_rready_i),
      .s_axil_rdata_o(s_axil_rdata_o),
      .s_axil_rresp_o(s_axil_rresp_o),
      .cfg_o(cfg),
      .desc_valid_o(desc_valid),
      .desc_ready_i(desc_ready),
      .desc_o(desc),
      .cpl_valid_i(cpl_valid),
      .cpl_ready_o(cpl_ready),
      .cpl_i(cpl),
      .retry_rd_en_i(retry_rd_en),
      .retry_rd_page_type_i(retry_rd_page_type),
      .retry_rd_entry_i(retry_rd_entry),
      .retry_rd_offsets_o(retry_rd_offsets),
      .llr_rd_en_i(llr_rd_en),
      .llr_rd_die_i(llr_rd_die),
      .llr_rd_page_type_i(llr_rd_page_type),
      .llr_rd_mode_i(llr_rd_mode),
      .llr_rd_table_o(llr_rd_table),
      .hist_req_valid_o(hist_req_valid),
      .hist_req_ready_i(hist_req_ready),
      .hist_req_write_o(hist_req_write),
      .hist_req_group_o(hist_req_group),
      .hist_req_page_type_o(hist_req_page_type),
      .hist_req_entry_o(hist_req_entry),
      .hist_rsp_valid_i(hist_rsp_valid),
      .hist_rsp_entry_i(hist_rsp_entry),
      .log_valid_i(log_valid),
      .log_ready_o(log_ready),
      .log_i(log_entry),
      .active_jobs_i(active_jobs),
      .quarantined_i(quarantined),
      .idle_i(idle),
      .miscorrection_i(miscorrection),
      .sense_error_i(sense_error),
      .axi_error_i(axi_error),
      .decode_done_i(decode_done),
      .stall_i(stall),
      .abort_req_valid_o(abort_req_valid),
      .abort_req_ready_i(abort_req_ready),
      .abort_req_tag_o(abort_req_tag),
      .inject_o(inject),
      .inject_done_i(dmem_inject_done || soft_inject_done || post_inject_done || xor_inject_done),
      .inject_missed_i(dmem_inject_missed),
      .mem_corrected_i     (dmem_mem_corrected | soft_mem_corrected | post_mem_corrected
                          | xor_mem_corrected),
      .mem_uncorrected_i   (dmem_mem_uncorrected | soft_mem_uncorrected
                          | post_mem_uncorrected | xor_mem_uncorrected),
      .irq_o(irq_o)
  );

  cl_sched u_sched (
      .clk_i               (clk_i),
      .rst_ni              (rst_sync_n),
      .cfg_i               (cfg),
      .desc_valid_i        (desc_valid),
      .desc_ready_o        (desc_ready),
      .desc_i              (desc),
      .cpl_valid_o         (cpl_valid),
      .cpl_ready_i         (cpl_ready),
      .cpl_o               (cpl),
      .sense_cmd_valid_o   (sense_cmd_valid),
      .sense_cmd_ready_i   (sense_cmd_ready),
      .sense_cmd_o         (sense_cmd),
      .sense_done_valid_i  (sense_done_valid),
      .sense_done_ready_o  (sense_done_ready),
      .sense_done_i        (sense_done),
      .slot_free_valid_o   (slot_free_valid),
      .slot_free_ready_i   (slot_free_ready),
      .slot_free_o         (slot_free),
      .hist_upd_valid_o    (hist_upd_valid),
      .hist_upd_ready_i    (hist_upd_ready),
      .hist_upd_o          (hist_upd),
      .dec_req_valid_o     (dec_req_valid),
      .dec_req_ready_i     (dec_req_ready),
      .dec_req_o           (dec_req),
      .dmem_evt_valid_i    (dmem_evt_valid),
      .dmem_evt_ready_o    (dmem_evt_ready),
      .dmem_evt_i          (dmem_evt),
      .post_result_valid_i (post_result_valid),
      .post_result_ready_o (post_result_ready),
      .post_result_i       (post_result),
      .valley_req_valid_o  (valley_req_valid),
      .valley_req_ready_i  (valley_req_ready),
      .valley_req_o        (valley_req),
      .valley_rsp_valid_i  (valley_rsp_valid),
      .valley_rsp_ready_o  (valley_rsp_ready),
      .valley_rsp_i        (valley_rsp),
      .abort_req_valid_i   (abort_req_valid),
      .abort_req_ready_o   (abort_req_ready),
      .abort_req_tag_i     (abort_req_tag),
      .abort_o             (abort),
      .abort_ack_i         (abort_ack),
      .xor_cmd_valid_o     (xor_cmd_valid),
      .xor_cmd_ready_i     (xor_cmd_ready),
      .xor_cmd_o           (xor_cmd),
      .xor_evt_valid_i     (xor_evt_valid),
      .xor_evt_ready_o     (xor_evt_ready),
      .xor_evt_i           (xor_evt),
      .soft_claim_valid_o  (soft_claim_valid),
      .soft_claim_o        (soft_claim),
      .soft_release_valid_o(soft_release_valid),
      .soft_release_o      (soft_release),
      .soft_valid_i        (soft_valid),
      .active_jobs_o       (active_jobs),
      .quarantined_o       (quarantined),
      .idle_o              (idle),
      .log_valid_o         (log_valid[CL_LOG_SCHED]),
      .log_ready_i         (log_ready[CL_LOG_SCHED]),
      .log_o               (log_entry[CL_LOG_SCHED])
  );

  cl_sense u_sense (
      .clk_i               (clk_i),
      .rst_ni              (rst_sync_n),
      .cfg_i               (cfg),
      .sense_cmd_valid_i   (sense_cmd_valid),
      .sense_cmd_ready_o   (sense_cmd_ready),
      .sense_cmd_i         (sense_cmd),
      .sense_done_valid_o  (sense_done_valid),
      .sense_done_ready_i  (sense_done_ready),
      .sense_done_o        (sense_done),
      .slot_free_valid_i   (slot_free_valid),
      .slot_free_ready_o   (slot_free_ready),
      .slot_free_i         (slot_free),
      .hist_upd_valid_i    (hist_upd_valid),
      .hist_upd_ready_o    (hist_upd_ready),
      .hist_upd_i          (hist_upd),
      .hist_req_valid_i    (hist_req_valid),
      .hist_req_ready_o    (hist_req_ready),
      .hist_req_write_i    (hist_req_write),
      .hist_req_group_i    (hist_req_group),
      .hist_req_page_type_i(hist_req_page_type),
      .hist_req_entry_i    (hist_req_entry),
      .hist_rsp_valid_o    (hist_rsp_valid),
      .hist_rsp_entry_o    (hist_rsp_entry),
      .retry_rd_en_o       (retry_rd_en),
      .retry_rd_page_type_o(retry_rd_page_type),
      .retry_rd_entry_o    (retry_rd_entry),
      .retry_rd_offsets_i  (retry_rd_offsets),
      .sense_req_valid_o   (sense_req_valid_o),
      .sense_req_ready_i   (sense_req_ready_i),
      .sense_req_o         (sense_req_o),
      .sense_tvalid_i      (sense_tvalid),
      .sense_tready_o      (sense_tready),
      .sense_tdata_i       (sense_tdata_i),
      .sense_tlast_i       (sense_tlast_i),
      .sense_tuser_i       (sense_tuser_i),
      .wr_req_valid_o      (wr_req_valid[CL_WR_CLIENT_SENSE]),
      .wr_req_ready_i      (wr_req_ready[CL_WR_CLIENT_SENSE]),
      .wr_req_o            (wr_req[CL_WR_CLIENT_SENSE]),
      .wr_data_valid_o     (wr_data_valid[CL_WR_CLIENT_SENSE]),
      .wr_data_ready_i     (wr_data_ready[CL_WR_CLIENT_SENSE]),
      .wr_data_o           (wr_data[CL_WR_CLIENT_SENSE]),
      .wr_resp_valid_i     (wr_resp_valid[CL_WR_CLIENT_SENSE]),
      .wr_resp_ready_o     (wr_resp_ready[CL_WR_CLIENT_SENSE]),
      .wr_resp_error_i     (wr_resp_error[CL_WR_CLIENT_SENSE]),
      .tap_valid_o         (tap_valid),
      .tap_ready_i         (soft_tap_ready),
      .tap_o               (tap),
      .count_valid_i       (count_valid),
      .count_i             (count),
      .sense_error_o       (sense_error),
      .log_valid_o         (log_valid[CL_LOG_SENSE]),
      .log_ready_i         (log_ready[CL_LOG_SENSE]),
      .log_o               (log_entry[CL_LOG_SENSE]),
      .abort_i             (abort),
      .abort_ack_o         (abort_ack[CL_ABORT_SENSE])
  );

  cl_vref u_vref (
      .clk_i             (clk_i),
      .rst_ni            (rst_sync_n),
      .cfg_i             (cfg),
      .tap_valid_i       (tap_valid),
      .tap_ready_i       (vref_tap_ready),
      .tap_i             (tap),
      .count_valid_o     (count_valid),
      .count_o           (count),
      .valley_req_valid_i(valley_req_valid),
      .valley_req_ready_o(valley_req_ready),
      .valley_req_i      (valley_req),
      .valley_rsp_valid_o(valley_rsp_valid),
      .valley_rsp_ready_i(valley_rsp_ready),
      .valley_rsp_o      (valley_rsp)
  );

  cl_soft u_soft (
      .clk_i               (clk_i),
      .rst_ni              (rst_sync_n),
      .cfg_i               (cfg),
      .tap_valid_i         (soft_tap_valid),
      .tap_ready_o         (soft_tap_ready),
      .tap_i               (tap),
      .soft_claim_valid_i  (soft_claim_valid),
      .soft_claim_i        (soft_claim),
      .soft_release_valid_i(soft_release_valid),
      .soft_release_i      (soft_release),
      .soft_valid_o        (soft_valid),
      .load_valid_i        (load_valid),
      .load_ready_o        (load_ready),
      .load_i              (load),
      .bank_wr_valid_o     (bank_wr_valid),
      .bank_wr_o           (bank_wr),
      .load_done_valid_o   (load_done_valid),
      .load_done_ready_i   (load_done_ready),
      .load_done_o         (load_done),
      .llr_rd_en_o         (llr_rd_en),
      .llr_rd_die_o        (llr_rd_die),
      .llr_rd_page_type_o  (llr_rd_page_type),
      .llr_rd_mode_o       (llr_rd_mode),
      .llr_rd_table_i      (llr_rd_table),
      .rd_req_valid_o      (rd_req_valid[CL_RD_CLIENT_LOAD]),
      .rd_req_ready_i      (rd_req_ready[CL_RD_CLIENT_LOAD]),
      .rd_req_o            (rd_req[CL_RD_CLIENT_LOAD]),
      .rd_data_valid_i     (rd_data_valid[CL_RD_CLIENT_LOAD]),
      .rd_data_ready_o     (rd_data_ready[CL_RD_CLIENT_LOAD]),
      .rd_data_i           (rd_data[CL_RD_CLIENT_LOAD]),
      .rd_data_last_i      (rd_data_last[CL_RD_CLIENT_LOAD]),
      .rd_data_error_i     (rd_data_error[CL_RD_CLIENT_LOAD]),
      .inject_i            (inject),
      .inject_done_o       (soft_inject_done),
      .mem_corrected_o     (soft_mem_corrected),
      .mem_uncorrected_o   (soft_mem_uncorrected)
  );

  cl_dmem u_dmem (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_sync_n),
      .cfg_i                   (cfg),
      .dec_req_valid_i         (dec_req_valid),
      .dec_req_ready_o         (dec_req_ready),
      .dec_req_i               (dec_req),
      .dmem_evt_valid_o        (dmem_evt_valid),
      .dmem_evt_ready_i        (dmem_evt_ready),
      .dmem_evt_o              (dmem_evt),
      .load_valid_o            (load_valid),
      .load_ready_i            (load_ready),
      .load_o                  (load),
      .bank_wr_valid_i         (bank_wr_valid),
      .bank_wr_i               (bank_wr),
      .load_done_valid_i       (load_done_valid),
      .load_done_ready_o       (load_done_ready),
      .load_done_i             (load_done),
      .eng_start_valid_o       (eng_start_valid),
      .eng_start_ready_i       (eng_start_ready),
      .eng_start_o             (eng_start),
      .eng_llr_rd_en_i         (eng_llr_rd_en),
      .eng_llr_rd_bank_i       (eng_llr_rd_bank),
      .eng_llr_rd_column_i     (eng_llr_rd_column),
      .eng_llr_rd_data_o       (eng_llr_rd_data),
      .eng_llr_rd_uncorrected_o(eng_llr_rd_uncorrected),
      .emem_req_i              (emem_req),
      .emem_rsp_o              (emem_rsp),
      .bank_release_valid_i    (bank_release_valid),
      .bank_release_i          (bank_release),
      .log_valid_o             (log_valid[CL_LOG_DMEM]),
      .log_ready_i             (log_ready[CL_LOG_DMEM]),
      .log_o                   (log_entry[CL_LOG_DMEM]),
      .inject_i                (inject),
      .inject_done_o           (dmem_inject_done),
      .inject_missed_o         (dmem_inject_missed),
      .mem_corrected_o         (dmem_mem_corrected),
      .mem_uncorrected_o       (dmem_mem_uncorrected),
      .abort_i                 (abort),
      .abort_ack_o             (abort_ack[CL_ABORT_DMEM])
  );

  cl_ldpc u_ldpc (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_sync_n),
      .cfg_i                   (cfg),
      .eng_start_valid_i       (eng_start_valid),
      .eng_start_ready_o       (eng_start_ready),
      .eng_start_i             (eng_start),
      .eng_llr_rd_en_o         (eng_llr_rd_en),
      .eng_llr_rd_bank_o       (eng_llr_rd_bank),
      .eng_llr_rd_column_o     (eng_llr_rd_column),
      .eng_llr_rd_data_i       (eng_llr_rd_data),
      .eng_llr_rd_uncorrected_i(eng_llr_rd_uncorrected),
      .emem_req_o              (emem_req),
      .emem_rsp_i              (emem_rsp),
      .out_valid_o             (dec_out_valid),
      .out_ready_i             (dec_out_ready),
      .out_head_o              (dec_out_head),
      .out_beat_o              (dec_out_beat),
      .decode_done_o           (decode_done),
      .stall_o                 (stall)
  );

  cl_post u_post (
      .clk_i               (clk_i),
      .rst_ni              (rst_sync_n),
      .cfg_i               (cfg),
      .in_valid_i          (dec_out_valid),
      .in_ready_o          (dec_out_ready),
      .in_head_i           (dec_out_head),
      .in_beat_i           (dec_out_beat),
      .rebuild_valid_i     (rebuild_valid),
      .rebuild_ready_o     (rebuild_ready),
      .rebuild_head_i      (rebuild_head),
      .rebuild_beat_i      (rebuild_beat),
      .rebuild_error_i     (rebuild_error),
      .bank_release_valid_o(bank_release_valid),
      .bank_release_o      (bank_release),
      .post_result_valid_o (post_result_valid),
      .post_result_ready_i (post_result_ready),
      .post_result_o       (post_result),
      .xor_beat_valid_o    (xor_beat_valid),
      .xor_beat_ready_i    (xor_beat_ready),
      .xor_beat_o          (xor_beat),
      .wr_req_valid_o      (wr_req_valid[CL_WR_CLIENT_POST]),
      .wr_req_ready_i      (wr_req_ready[CL_WR_CLIENT_POST]),
      .wr_req_o            (wr_req[CL_WR_CLIENT_POST]),
      .wr_data_valid_o     (wr_data_valid[CL_WR_CLIENT_POST]),
      .wr_data_ready_i     (wr_data_ready[CL_WR_CLIENT_POST]),
      .wr_data_o           (wr_data[CL_WR_CLIENT_POST]),
      .wr_resp_valid_i     (wr_resp_valid[CL_WR_CLIENT_POST]),
      .wr_resp_ready_o     (wr_resp_ready[CL_WR_CLIENT_POST]),
      .wr_resp_error_i     (wr_resp_error[CL_WR_CLIENT_POST]),
      .abort_i             (abort),
      .abort_ack_o         (abort_ack[CL_ABORT_POST]),
      .dmem_abort_ack_i    (abort_ack[CL_ABORT_DMEM]),
      .xor_abort_ack_i     (abort_ack[CL_ABORT_XOR]),
      .inject_i            (inject),
      .inject_done_o       (post_inject_done),
      .mem_corrected_o     (post_mem_corrected),
      .mem_uncorrected_o   (post_mem_uncorrected),
      .miscorrection_o     (miscorrection),
      .log_valid_o         (log_valid[CL_LOG_POST]),
      .log_ready_i         (log_ready[CL_LOG_POST]),
      .log_o               (log_entry[CL_LOG_POST])
  );

  // Stripe rebuild. A build without XOR has no stripe job, so cl_top
  // answers the abort for the missing unit one cycle after each request.
  if (CL_XOR_EN) begin : g_xor
    cl_xor u_xor (
        .clk_i            (clk_i),
        .rst_ni           (rst_sync_n),
        .xor_cmd_valid_i  (xor_cmd_valid),
        .xor_cmd_ready_o  (xor_cmd_ready),
        .xor_cmd_i        (xor_cmd),
        .xor_evt_valid_o  (xor_evt_valid),
        .xor_evt_ready_i  (xor_evt_ready),
        .xor_evt_o        (xor_evt),
        .xor_beat_valid_i (xor_beat_valid),
        .xor_beat_ready_o (xor_beat_ready),
        .xor_beat_i       (xor_beat),
        .rebuild_valid_o  (rebuild_valid),
        .rebuild_ready_i  (rebuild_ready),
        .rebuild_head_o   (rebuild_head),
        .rebuild_beat_o   (rebuild_beat),
        .rebuild_error_o  (rebuild_error),
        .rd_req_valid_o   (rd_req_valid[CL_RD_CLIENT_XOR]),
        .rd_req_ready_i   (rd_req_ready[CL_RD_CLIENT_XOR]),
        .rd_req_o         (rd_req[CL_RD_CLIENT_XOR]),
        .rd_data_valid_i  (rd_data_valid[CL_RD_CLIENT_XOR]),
        .rd_data_ready_o  (rd_data_ready[CL_RD_CLIENT_XOR]),
        .rd_data_i        (rd_data[CL_RD_CLIENT_XOR]),
        .rd_data_last_i   (rd_data_last[CL_RD_CLIENT_XOR]),
        .rd_data_error_i  (rd_data_error[CL_RD_CLIENT_XOR]),
        .abort_i          (abort),
        .abort_ack_o      (abort_ack[CL_ABORT_XOR]),
        .inject_i         (inject),
        .inject_done_o    (xor_inject_done),
        .mem_corrected_o  (xor_mem_corrected),
        .mem_uncorrected_o(xor_mem_uncorrected)
    );
  end else begin : g_no_xor
    logic abort_ack_q;

    always_ff @(posedge clk_i or negedge rst_sync_n) begin
      if (!rst_sync_n) begin
        abort_ack_q <= 1'b0;
      end else begin
        abort_ack_q <= abort.valid;
      end
    end

    assign abort_ack[CL_ABORT_XOR] = abort_ack_q;
    assign xor_cmd_ready = 1'b0;
    assign xor_evt_valid = 1'b0;
    assign xor_evt = '0;
    assign xor_beat_ready = 1'b1;
    assign rebuild_valid = 1'b0;
    assign rebuild_head = '0;
    assign rebuild_beat = '0;
    assign rebuild_error = 1'b0;
    assign xor_inject_done = 1'b0;
    assign xor_mem_corrected = '0;
    assign xor_mem_uncorrected = '0;
    assign rd_req_valid[CL_RD_CLIENT_XOR] = 1'b0;
    assign rd_req[CL_RD_CLIENT_XOR] = '0;
    assign rd_data_ready[CL_RD_CLIENT_XOR] = 1'b1;

    logic unused_xor;
    assign unused_xor = ^{xor_cmd, xor_evt_ready, xor_beat, rebuild_ready,
                          rd_req_ready[CL_RD_CLIENT_XOR], rd_data_valid[CL_RD_CLIENT_XOR],
                          rd_data[CL_RD_CLIENT_XOR], rd_data_last[CL_RD_CLIENT_XOR],
                          rd_data_error[CL_RD_CLIENT_XOR]};

    `CL_ASSERT_CLK(cl_top_no_xor_cmd, !xor_cmd_valid && !xor_beat_valid, clk_i, rst_sync_n)
  end

  cl_axi u_axi (
      .clk_i          (clk_i),
      .rst_ni         (rst_sync_n),
      .m_axi_awvalid_o(m_axi_awvalid_o),
      .m_axi_awready_i(m_axi_awready_i),
      .m_axi_awid_o   (m_axi_awid_o),
      .m_axi_awaddr_o (m_axi_awaddr_o),
      .m_axi_awlen_o  (m_axi_awlen_o),
      .m_axi_awsize_o (m_axi_awsize_o),
      .m_axi_awburst_o(m_axi_awburst_o),
      .m_axi_awcache_o(m_axi_awcache_o),
      .m_axi_awprot_o (m_axi_awprot_o),
      .m_axi_wvalid_o (m_axi_wvalid_o),
      .m_axi_wready_i (m_axi_wready_i),
      .m_axi_wdata_o  (m_axi_wdata_o),
      .m_axi_wstrb_o  (m_axi_wstrb_o),
      .m_axi_wlast_o  (m_axi_wlast_o),
      .m_axi_bvalid_i (axi_bvalid),
      .m_axi_bready_o (axi_bready),
      .m_axi_bid_i    (m_axi_bid_i),
      .m_axi_bresp_i  (m_axi_bresp_i),
      .m_axi_arvalid_o(m_axi_arvalid_o),
      .m_axi_arready_i(m_axi_arready_i),
      .m_axi_arid_o   (m_axi_arid_o),
      .m_axi_araddr_o (m_axi_araddr_o),
      .m_axi_arlen_o  (m_axi_arlen_o),
      .m_axi_arsize_o (m_axi_arsize_o),
      .m_axi_arburst_o(m_axi_arburst_o),
      .m_axi_arcache_o(m_axi_arcache_o),
      .m_axi_arprot_o (m_axi_arprot_o),
      .m_axi_rvalid_i (axi_rvalid),
      .m_axi_rready_o (axi_rready),
      .m_axi_rid_i    (m_axi_rid_i),
      .m_axi_rdata_i  (m_axi_rdata_i),
      .m_axi_rresp_i  (m_axi_rresp_i),
      .m_axi_rlast_i  (m_axi_rlast_i),
      .rd_req_valid_i (rd_req_valid),
      .rd_req_ready_o (rd_req_ready),
      .rd_req_i       (rd_req),
      .rd_data_valid_o(rd_data_valid),
      .rd_data_ready_i(rd_data_ready),
      .rd_data_o      (rd_data),
      .rd_data_last_o (rd_data_last),
      .rd_data_error_o(rd_data_error),
      .wr_req_valid_i (wr_req_valid),
      .wr_req_ready_o (wr_req_ready),
      .wr_req_i       (wr_req),
      .wr_data_valid_i(wr_data_valid),
      .wr_data_ready_o(wr_data_ready),
      .wr_data_i      (wr_data),
      .wr_resp_valid_o(wr_resp_valid),
      .wr_resp_ready_i(wr_resp_ready),
      .wr_resp_error_o(wr_resp_error),
      .axi_error_o    (axi_error)
  );

  // No valid output while the synchronized reset is held
  `CL_ASSERT_CLK(
      cl_top_quiet_in_reset,
      !rst_sync_n |-> !(s_axil_bvalid_o || s_axil_rvalid_o || sense_req_valid_o || m_axi_awvalid_o || m_axi_wvalid_o || m_axi_arvalid_o || irq_o),
      clk_i, 1'b1)

endmodule
