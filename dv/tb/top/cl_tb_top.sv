// Top-level testbench of cl_top
`timescale 1ns / 100ps

module cl_tb_top;

  import cl_pkg::*;
  import cl_code_pkg::*;
  import cl_reg_pkg::*;
  import cl_tb_pkg::*;

  localparam int unsigned SlotCount = CL_JOBS * CL_SLOTS_PER_JOB;
  localparam int unsigned CwBursts = CL_CW_BEATS / 16;
  localparam int unsigned HistorySlots = CL_HISTORY_GROUPS * CL_PAGE_TYPES;
  localparam logic [7:0] OutFill = 8'hE5;
  // Sweep and soft senses are staged into the last slot of their job, never read back
  localparam int ScratchSlot = CL_SLOTS_PER_JOB - 1;

  // Clock and reset
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1.3 clk = ~clk;
  end

  // AXI4-Lite
  logic                   s_axil_awvalid;
  logic                   s_axil_awready;
  logic           [ 15:0] s_axil_awaddr;
  logic           [  2:0] s_axil_awprot;
  logic                   s_axil_wvalid;
  logic                   s_axil_wready;
  logic           [ 31:0] s_axil_wdata;
  logic           [  3:0] s_axil_wstrb;
  logic                   s_axil_bvalid;
  logic                   s_axil_bready;
  logic           [  1:0] s_axil_bresp;
  logic                   s_axil_arvalid;
  logic                   s_axil_arready;
  logic           [ 15:0] s_axil_araddr;
  logic           [  2:0] s_axil_arprot;
  logic                   s_axil_rvalid;
  logic                   s_axil_rready;
  logic           [ 31:0] s_axil_rdata;
  logic           [  1:0] s_axil_rresp;

  // AXI4 to the staging buffer
  logic                   m_axi_awvalid;
  logic                   m_axi_awready;
  logic           [  3:0] m_axi_awid;
  logic           [ 31:0] m_axi_awaddr;
  logic           [  7:0] m_axi_awlen;
  logic           [  2:0] m_axi_awsize;
  logic           [  1:0] m_axi_awburst;
  logic           [  3:0] m_axi_awcache;
  logic           [  2:0] m_axi_awprot;
  logic                   m_axi_wvalid;
  logic                   m_axi_wready;
  logic           [255:0] m_axi_wdata;
  logic           [ 31:0] m_axi_wstrb;
  logic                   m_axi_wlast;
  logic                   m_axi_bvalid;
  logic                   m_axi_bready;
  logic           [  3:0] m_axi_bid;
  logic           [  1:0] m_axi_bresp;
  logic                   m_axi_arvalid;
  logic                   m_axi_arready;
  logic           [  3:0] m_axi_arid;
  logic           [ 31:0] m_axi_araddr;
  logic           [  7:0] m_axi_arlen;
  logic           [  2:0] m_axi_arsize;
  logic           [  1:0] m_axi_arburst;
  logic           [  3:0] m_axi_arcache;
  logic           [  2:0] m_axi_arprot;
  logic                   m_axi_rvalid;
  logic                   m_axi_rready;
  logic           [  3:0] m_axi_rid;
  logic           [255:0] m_axi_rdata;
  logic           [  1:0] m_axi_rresp;
  logic                   m_axi_rlast;

  // Sense ports and interrupt
  logic                   sense_req_valid;
  logic                   sense_req_ready;
  cl_sense_req_t          sense_req;
  logic                   sense_tvalid;
  logic                   sense_tready;
  logic           [127:0] sense_tdata;
  logic                   sense_tlast;
  cl_sense_user_t         sense_tuser;
  logic                   irq;

  cl_top u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .s_axil_awvalid_i (s_axil_awvalid),
      .s_axil_awready_o (s_axil_awready),
      .s_axil_awaddr_i  (s_axil_awaddr),
      .s_axil_awprot_i  (s_axil_awprot),
      .s_axil_wvalid_i  (s_axil_wvalid),
      .s_axil_wready_o  (s_axil_wready),
      .s_axil_wdata_i   (s_axil_wdata),
      .s_axil_wstrb_i   (s_axil_wstrb),
      .s_axil_bvalid_o  (s_axil_bvalid),
      .s_axil_bready_i  (s_axil_bready),
      .s_axil_bresp_o   (s_axil_bresp),
      .s_axil_arvalid_i (s_axil_arvalid),
      .s_axil_arready_o (s_axil_arready),
      .s_axil_araddr_i  (s_axil_araddr),
      .s_axil_arprot_i  (s_axil_arprot),
      .s_axil_rvalid_o  (s_axil_rvalid),
      .s_axil_rready_i  (s_axil_rready),
      .s_axil_rdata_o   (s_axil_rdata),
      .s_axil_rresp_o   (s_axil_rresp),
      .m_axi_awvalid_o  (m_axi_awvalid),
      .m_axi_awready_i  (m_axi_awready),
      .m_axi_awid_o     (m_axi_awid),
      .m_axi_awaddr_o   (m_axi_awaddr),
      .m_axi_awlen_o    (m_axi_awlen),
      .m_axi_awsize_o   (m_axi_awsize),
      .m_axi_awburst_o  (m_axi_awburst),
      .m_axi_awcache_o  (m_axi_awcache),
      .m_axi_awprot_o   (m_axi_awprot),
      .m_axi_wvalid_o   (m_axi_wvalid),
      .m_axi_wready_i   (m_axi_wready),
      .m_axi_wdata_o    (m_axi_wdata),
      .m_axi_wstrb_o    (m_axi_wstrb),
      .m_axi_wlast_o    (m_axi_wlast),
      .m_axi_bvalid_i   (m_axi_bvalid),
      .m_axi_bready_o   (m_axi_bready),
      .m_axi_bid_i      (m_axi_bid),
      .m_axi_bresp_i    (m_axi_bresp),
      .m_axi_arvalid_o  (m_axi_arvalid),
      .m_axi_arready_i  (m_axi_arready),
      .m_axi_arid_o     (m_axi_arid),
      .m_axi_araddr_o   (m_axi_araddr),
      .m_axi_arlen_o    (m_axi_arlen),
      .m_axi_arsize_o   (m_axi_arsize),
      .m_axi_arburst_o  (m_axi_arburst),
      .m_axi_arcache_o  (m_axi_arcache),
      .m_axi_arprot_o   (m_axi_arprot),
      .m_axi_rvalid_i   (m_axi_rvalid),
      .m_axi_rready_o   (m_axi_rready),
      .m_axi_rid_i      (m_axi_rid),
      .m_axi_rdata_i    (m_axi_rdata),
      .m_axi_rresp_i    (m_axi_rresp),
      .m_axi_rlast_i    (m_axi_rlast),
      .sense_req_valid_o(sense_req_valid),
      .sense_req_ready_i(sense_req_ready),
      .sense_req_o      (sense_req),
      .sense_tvalid_i   (sense_tvalid),
      .sense_tready_o   (sense_tready),
      .sense_tdata_i    (sense_tdata),
      .sense_tlast_i    (sense_tlast),
      .sense_tuser_i    (sense_tuser),
      .irq_o            (irq)
  );

  cl_tb_axil u_axil (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .awvalid_o(s_axil_awvalid),
      .awready_i(s_axil_awready),
      .awaddr_o (s_axil_awaddr),
      .awprot_o (s_axil_awprot),
      .wvalid_o (s_axil_wvalid),
      .wready_i (s_axil_wready),
      .wdata_o  (s_axil_wdata),
      .wstrb_o  (s_axil_wstrb),
      .bvalid_i (s_axil_bvalid),
      .bready_o (s_axil_bready),
      .bresp_i  (s_axil_bresp),
      .arvalid_o(s_axil_arvalid),
      .arready_i(s_axil_arready),
      .araddr_o (s_axil_araddr),
      .arprot_o (s_axil_arprot),
      .rvalid_i (s_axil_rvalid),
      .rready_o (s_axil_rready),
      .rdata_i  (s_axil_rdata),
      .rresp_i  (s_axil_rresp)
  );

  cl_tb_axi_mem u_mem (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .awvalid_i(m_axi_awvalid),
      .awready_o(m_axi_awready),
      .awid_i   (m_axi_awid),
      .awaddr_i (m_axi_awaddr),
      .awlen_i  (m_axi_awlen),
      .awsize_i (m_axi_awsize),
      .awburst_i(m_axi_awburst),
      .awcache_i(m_axi_awcache),
      .awprot_i (m_axi_awprot),
      .wvalid_i (m_axi_wvalid),
      .wready_o (m_axi_wready),
      .wdata_i  (m_axi_wdata),
      .wstrb_i  (m_axi_wstrb),
      .wlast_i  (m_axi_wlast),
      .bvalid_o (m_axi_bvalid),
      .bready_i (m_axi_bready),
      .bid_o    (m_axi_bid),
      .bresp_o  (m_axi_bresp),
      .arvalid_i(m_axi_arvalid),
      .arready_o(m_axi_arready),
      .arid_i   (m_axi_arid),
      .araddr_i (m_axi_araddr),
      .arlen_i  (m_axi_arlen),
      .arsize_i (m_axi_arsize),
      .arburst_i(m_axi_arburst),
      .arcache_i(m_axi_arcache),
      .arprot_i (m_axi_arprot),
      .rvalid_o (m_axi_rvalid),
      .rready_i (m_axi_rready),
      .rid_o    (m_axi_rid),
      .rdata_o  (m_axi_rdata),
      .rresp_o  (m_axi_rresp),
      .rlast_o  (m_axi_rlast)
  );

  cl_tb_sense u_sense (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .req_valid_i(sense_req_valid),
      .req_ready_o(sense_req_ready),
      .req_i      (sense_req),
      .tvalid_o   (sense_tvalid),
      .tready_i   (sense_tready),
      .tdata_o    (sense_tdata),
      .tlast_o    (sense_tlast),
      .tuser_o    (sense_tuser)
  );

  // Run options
  string test_name;
  longint unsigned seed;
  int job_scale = 0;
  longint unsigned cycle_budget;
  longint unsigned cycle;
  real fresh_ber;
  real aged_retention_mv;
  tb_random rng;

  // Shadow of the block's configuration and tables
  int cfg_iter_limit;
  int cfg_retry_limit;
  int cfg_retry_length[CL_PAGE_TYPES];
  int cfg_erased_threshold;
  int cfg_soft_step;
  int cfg_sweep_step;
  int cfg_restart_limit;
  logic [31:0] cfg_staging_base;
  byte retry_shadow[CL_PAGE_TYPES][CL_RETRY_ENTRIES * CL_LEVELS];
  byte llr_shadow[CL_DIES][CL_PAGE_TYPES][3 * CL_SOFT_INDICES];
  int history_shadow[HistorySlots];

  // Jobs
  tb_job jobs[$];
  int live_by_tag[int];
  int live_by_addr[longint unsigned];
  int member_owner[longint unsigned];
  int stopped_by_addr[longint unsigned];
  int late_requests = 0;
  int member_index[longint unsigned];
  int list_owner[longint unsigned];

  // Stripe list read errors placed at launch, by job index: the member whose record the
  // first failed beat carries, its burst, whether every beat of the burst fails or that one
  // with SLVERR or DECERR, the index of a burst rule, and the model's runs with the error
  // moved to each earlier record (RES_FIELDS words a run, the planned run last). Those are
  // the completions the block may give when it takes the error before all the members
  // listed ahead of it have been decoded. The planned run needs the failed record unless a
  // member failure ahead of it, or a step before XOR, ends the job the same way with the
  // error placed past the list.
  int list_member[int];
  int list_burst[int];
  bit list_whole[int];
  bit list_decerr[int];
  int list_rule[int];
  int list_prefix[int][$];
  bit list_record_needed[int];
  // A test may fix the record and response of the next list error launched (one beat)
  int list_pinned_member = -1;
  bit list_pinned_decerr;

  // Code 4 entries that failed list reads of completed jobs must have logged
  typedef struct {
    int    ctx;
    int    gen;
    int    member;
    string who;
  } list_log_t;
  list_log_t list_logs[$];

  int out_owner[longint unsigned];
  int hard_owner[longint unsigned];
  int slot_owner[int];
  int group_next[CL_HISTORY_GROUPS];
  int next_tag = 0;
  longint unsigned next_buffer_addr;
  int live_count = 0;
  int completions = 0;
  int desc_tail = 0;
  int desc_head_seen = 0;
  int cpl_head = 0;
  int max_cpl_fill = 0;
  int reset_epoch = 0;

  // Completion reader control
  bit reader_run = 0;
  bit reader_active = 0;
  bit reader_hold = 0;
  bit reader_irq = 0;
  int reader_delay = 0;
  // Share of completions whose tag is aborted right after the entry is read
  int abort_completed_pct = 0;
  int aborts_after_completion = 0;

  // Staging slots: free, being written, fully staged and not yet loaded, loaded once (a
  // restart may load it again), or not tracked
  typedef enum int {
    SLOT_FREE,
    SLOT_FILLING,
    SLOT_STAGED,
    SLOT_LOADED,
    SLOT_UNTRACKED
  } slot_state_e;

  // One sense response as the staging monitor tracks it: its request, the job and stripe
  // member it was sensed for (or -1), and whether it was sent with a fault
  typedef struct {
    sense_request_t request;
    int             job;
    int             member;
    bit             faulted;
  } stage_source_t;

  slot_state_e                      slot_state                      [    SlotCount];
  stage_source_t                    slot_source                     [    SlotCount];
  bit                               slot_sourced                    [    SlotCount];
  bit             [CL_CW_BEATS-1:0] slot_written                    [    SlotCount];
  bit             [CL_CW_BEATS-1:0] slot_read                       [    SlotCount];
  int                               ctx_gen                         [      CL_JOBS];
  int                               ctx_scratch                     [      CL_JOBS];

  // Responses that have started on the sense stream and not yet begun their staging fill,
  // oldest first. The block stages responses in stream order, so the next fill of a
  // context belongs to its oldest pending response.
  stage_source_t                    stage_pending                   [            $];
  int                               stage_unsure                    [      CL_JOBS];
  int                               stage_mismatches = 0;
  int                               stage_mismatch_slot = -1;
  stage_source_t                    stage_last_checked;
  // Fills that started while the context's oldest pending response had failed and were tied
  // by their data, and bursts of fills that are never loaded compared as they were written
  int                               stage_behind_failed = 0;
  int                               stage_bursts_compared = 0;
  // Beats that failed responses never completed on the stream but their fills wrote
  int                               stage_uncarried = 0;

  // Planted buffer fault of the staging_wrong_job and staging_failed_sense tests: the next
  // fill of the context is overwritten with the donor's sense data as it arrives, and
  // behind_failed tells whether the context's oldest pending response had failed then
  int                               stage_fault_ctx = -1;
  int                               stage_fault_slot = -1;
  bit                               stage_fault_done = 1'b0;
  bit                               stage_fault_behind_failed = 1'b0;
  sense_request_t                   stage_fault_donor;
  int                               scratch_writes = 0;
  int                               staged_slots = 0;
  int                               loaded_slots = 0;
  int                               reloaded_slots = 0;

  // Soft senses at the port: requests not yet answered per job and generation, the jobs
  // holding soft senses at once, and the end of each job's latest soft response
  int                               soft_pending                    [int];
  int                               soft_jobs_max = 0;
  realtime                          soft_end_time                   [      CL_JOBS];
  cl_role_t                         soft_end_role                   [      CL_JOBS];

  // Decoder starts at cl_top's engine start handshake
  realtime                          eng_start_times                 [            $];
  longint unsigned                  eng_start_cycles                [            $];
  int                               eng_starts;

  // Completions that matched the model in every field, and their decodes per step
  int                               exact_jobs;
  int                               exact_payloads                  [     CL_STEPS];
  int                               exact_decodes                   [     CL_STEPS];

  // Events expected in the error log and counters since the last reset
  int                               expect_log                      [           16];
  int                               expect_miscorrections = 0;
  int                               expect_decodes = 0;
  int                               expect_decodes_slack = 0;
  int                               expect_miscorrections_slack = 0;
  int                               log_slack                       [           16];
  int                               expect_restarts = 0;
  int                               expect_timeouts = 0;
  int                               expect_aborts = 0;
  int                               expect_corrected_bits = 0;
  int                               expect_delivered_step           [     CL_STEPS];
  int                               expect_mem_corrected            [      CL_MEMS];
  int                               expect_mem_uncorrected          [      CL_MEMS];
  int                               expect_mem_uncorrected_slack    [      CL_MEMS];
  // Double-bit errors of jobs whose flip could lie in more than one memory, checked
  // against the sum over all memories
  int                               expect_mem_uncorrected_shared;
  bit                               log_internal_free = 1'b0;
  // Error log entries popped by a test while jobs ran, by code
  int                               log_popped                      [           16];
  bit                               mem_corrected_loose = 1'b0;
  int                               refused_writes = 0;
  // Error log checked entry by entry (log_exact): the entries each stream of events must
  // log, in the order the stream offers them, and the bag, whose entries come in any order.
  // A stream is a subset of one source's events whose offer order the ports show.
  typedef enum int {
    LOG_REGS,
    LOG_SENSE_ENDS,
    LOG_DESCRIPTORS,
    LOG_BAG
  } log_stream_e;
  localparam int LogStreams = 4;
  bit                               log_exact = 1'b0;
  tb_log_entry                      log_expected                    [ LogStreams][$];
  int                               log_entries_matched;
  int                               log_entries_dropped;
  int                               log_matched                     [ LogStreams];
  // Logged events close together at the ports: sense ends within 4 cycles of the last one,
  // and refusals answered within 8 cycles of a logged sense end or an AXI error response
  longint unsigned                  log_sense_end_cycle;
  longint unsigned                  log_axi_error_cycle;
  int                               log_sense_ends_close;
  int                               log_refusals_close;
  int                               sense_failed_base;
  int                               sense_length_base;
  int                               sense_spurious_base;
  int                               mem_write_fail_base;
  int                               mem_read_fail_base;
  int                               mem_read_beat_fail_base;

  // Double-bit flips of the random mix: memories of the flips armed and not yet matched to
  // a completion, flips seen taken, and flips matched to a completed or a stopped job
  int                               doubles_open                    [            $];
  int                               doubles_taken;
  int                               doubles_found;
  int                               doubles_stopped;

  // Scratch buffers for DPI calls
  byte unsigned                     scratch_cw                      [     CW_BYTES];
  byte unsigned                     scratch_payload                 [PAYLOAD_BYTES];
  int                               scratch_kinds                   [        3 * 4];
  byte                              scratch_offsets                 [    CL_LEVELS];

  // Reset rule: every ready and valid output low while rst_ni is low and for the first
  // three edges after it rises (two synchronizer edges and the first cycle after release)
  int unsigned                      edges_since_release;

  function automatic void check_quiet(string when);
    if (s_axil_awready || s_axil_wready || s_axil_arready || s_axil_bvalid || s_axil_rvalid)
      tb_fail($sformatf("AXI4-Lite port active %s", when));
    if (m_axi_awvalid || m_axi_wvalid || m_axi_arvalid || m_axi_bready || m_axi_rready)
      tb_fail($sformatf("AXI4 port active %s", when));
    if (sense_req_valid || sense_tready) tb_fail($sformatf("sense port active %s", when));
    if (irq) tb_fail($sformatf("irq_o high %s", when));
  endfunction

  // With a random initial state the synchronized reset can start low, so no falling edge
  // resets the flops before the first clock edges; the checks start after two edges in reset
  int unsigned edges_in_reset;
  bit          reset_settled;
  // A reset pulse that ends before the next clock edge still restarts the count
  bit          reset_pulse_seen;

  initial begin
    edges_in_reset = 0;
    reset_settled  = 1'b0;
    reset_pulse_seen = 1'b0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      edges_since_release <= 0;
      reset_pulse_seen = 1'b0;
      if (reset_settled) check_quiet("while rst_ni is low");
      edges_in_reset++;
      if (edges_in_reset >= 2) reset_settled = 1'b1;
    end else begin
      int unsigned edges;
      edges = reset_pulse_seen ? 0 : edges_since_release;
      reset_pulse_seen = 1'b0;
      if (edges < 1000) edges_since_release <= edges + 1;
      if (edges < 3 && reset_settled)
        check_quiet($sformatf("at edge %0d after rst_ni rose", edges + 1));
    end
  end

  always @(negedge rst_n) begin
    reset_pulse_seen = 1'b1;
    #0.2;
    if (!rst_n && reset_settled) check_quiet("just after rst_ni fell");
  end

  // Helpers
  function automatic longint unsigned staging_end();
    return longint'(cfg_staging_base) + longint'(STAGING_BYTES);
  endfunction

  function automatic logic [255:0] bytes_beat(const ref byte unsigned data[CW_BYTES], int beat);
    logic [255:0] value;
    for (int b = 0; b < 32; b++) value[8*b+:8] = data[32*beat+b];
    return value;
  endfunction

  function automatic logic [31:0] alloc_buffer(int bytes);
    longint unsigned addr;
    addr = next_buffer_addr + 32 * longint'(rng.range(0, 40));
    next_buffer_addr = addr + longint'((bytes + 31) / 32 * 32);
    return 32'(addr);
  endfunction

  // Completion writes as the ports date them, by ring position (CPL_TAIL value). With
  // IRQ_MASK at CPL alone, irq_o rises one cycle after a write into an empty ring, and that
  // entry sits at cpl_head. A write into a ring that holds entries shows at no port, so it
  // is dated by the CPL_TAIL read that first showed it, which is only an upper bound.
  longint unsigned cpl_written_by[int];
  logic            irq_q;
  logic      [5:0] irq_mask_seen;
  longint unsigned irq_mask_changed;
  logic     [15:0] axil_write_addr[$];
  logic     [31:0] axil_write_data[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      irq_mask_seen = '0;
      irq_mask_changed = cycle;
      axil_write_addr.delete();
      axil_write_data.delete();
    end else begin
      if (s_axil_awvalid && s_axil_awready) axil_write_addr.push_back(s_axil_awaddr);
      if (s_axil_wvalid && s_axil_wready)
        axil_write_data.push_back((s_axil_wstrb == 4'hF) ? s_axil_wdata : 'x);
      if (s_axil_bvalid && s_axil_bready && axil_write_addr.size() != 0 &&
          axil_write_data.size() != 0) begin
        logic [15:0] addr;
        logic [31:0] data;
        addr = axil_write_addr.pop_front();
        data = axil_write_data.pop_front();
        if (addr == CL_REG_IRQ_MASK && s_axil_bresp == RESP_OKAY) begin
          irq_mask_seen = data[5:0];
          irq_mask_changed = cycle;
        end
      end
    end
  end

  // No IRQ_MASK write open or answered in the last few cycles
  function automatic bit irq_mask_quiet();
    foreach (axil_write_addr[i]) if (axil_write_addr[i] == CL_REG_IRQ_MASK) return 1'b0;
    return cycle > irq_mask_changed + 4;
  endfunction

  function automatic void note_written(int position, longint unsigned when);
    if (!cpl_written_by.exists(position & 127) || cpl_written_by[position & 127] > when)
      cpl_written_by[position & 127] = when;
  endfunction

  // A CPL_TAIL read that returned by now: every entry from cpl_head up to it was written.
  // Dates of positions outside that range are left from entries read elsewhere.
  function automatic void note_tail(int tail);
    foreach (cpl_written_by[p])
      if (((p - cpl_head) & 127) >= ((tail - cpl_head) & 127)) cpl_written_by.delete(p);
    for (int p = cpl_head; p != (tail & 127); p = (p + 1) & 127) note_written(p, cycle);
  endfunction

  // Cycle at which each request taken on the port was first shown, in the order taken. A
  // request shown before its job's completion counts as issued and may be taken after it.
  // Sampled in the scoreboard's own clock block, so each entry pairs with one request of the
  // channel model's log whichever block runs first.
  longint unsigned request_shown_cycle;
  bit              request_held;
  longint unsigned taken_shown_cycles  [$];

  always @(posedge clk) begin
    if (!rst_n) irq_q <= 1'b0;
    else irq_q <= irq;
    if (rst_n && irq && !irq_q && irq_mask_quiet() && irq_mask_seen == 6'(1 << CL_IRQ_CPL_BIT)) begin
      cpl_written_by.delete();
      note_written(cpl_head, cycle);
    end
  end

  // The write cycle of the entry at cpl_head, which is being read now, and no later than now
  function automatic longint unsigned take_written();
    longint unsigned when;
    when = cycle;
    if (cpl_written_by.exists(cpl_head) && cpl_written_by[cpl_head] < when)
      when = cpl_written_by[cpl_head];
    cpl_written_by.delete(cpl_head);
    return when;
  endfunction

  function automatic void note_request_port();
    if (!rst_n) begin
      request_held = 1'b0;
      return;
    end
    if (sense_req_valid && !request_held) request_shown_cycle = cycle;
    if (sense_req_valid && sense_req_ready) taken_shown_cycles.push_back(request_shown_cycle);
    request_held = sense_req_valid && !sense_req_ready;
  endfunction

  // A completed job owns the request if the completion names its context, the generation
  // matches once known, and the address is the job's own or that of the member the role
  // names. The context comes from the completion, because a stopped job may have had no
  // request taken before it.
  function automatic bit shown_before_completion(sense_request_t request, longint unsigned shown);
    longint unsigned key;
    key = addr_key(request.address);
    foreach (jobs[i]) begin
      bit owned;
      if (!jobs[i].completed || (jobs[i].completed_ctx != int'(request.req.tag.job))) continue;
      if ((jobs[i].generation >= 0) && (jobs[i].generation != int'(request.req.tag.gen))) continue;
      owned = (addr_key(jobs[i].address) == key);
      foreach (jobs[i].members[m])
      if ((addr_key(jobs[i].members[m]) == key)
          && (int'(request.req.tag.role) == int'(CL_ROLE_XOR_BASE) + m))
        owned = 1'b1;
      if (owned && (jobs[i].done_cycle > shown)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Scoreboard events from the channel model
  task automatic handle_sense_request(sense_request_t request);
    /* verilator no_inline_task */
    longint unsigned key;
    tb_job job;
    int n;
    longint unsigned shown;
    key = addr_key(request.address);
    if (taken_shown_cycles.size() == 0) begin
      tb_fail($sformatf("sense request tag %h logged with no handshake seen", request.req.tag));
      shown = cycle;
    end else begin
      shown = taken_shown_cycles.pop_front();
    end
    if (!live_by_addr.exists(key) && !member_owner.exists(key)
        && shown_before_completion(request, shown))
      return;
    // Queued senses of a stopped job are withdrawn before its completion is written
    if (!live_by_addr.exists(key) && stopped_by_addr.exists(key)) begin
      late_requests++;
      tb_fail($sformatf(
              "sense request tag %h for %s after its %s completion",
              request.req.tag,
              jobs[stopped_by_addr[key]].describe(),
              status_name(
                  jobs[stopped_by_addr[key]].result[RES_STATUS]
              )
              ));
      return;
    end
    if (!live_by_addr.exists(key) && member_owner.exists(key)) begin
      handle_member_request(request, jobs[member_owner[key]], member_index[key]);
      return;
    end
    if (!live_by_addr.exists(key)) begin
      tb_fail($sformatf(
              "sense request tag %h for die %0d block %0d page %0d type %0d cw %0d: no live job",
              request.req.tag,
              request.address.die,
              request.address.block,
              request.address.page,
              request.address.page_type,
              request.address.codeword
              ));
      return;
    end
    job = jobs[live_by_addr[key]];
    n   = job.senses_seen;
    job.senses_seen++;
    if (n == 0) foreach (job.first_offsets[l]) job.first_offsets[l] = request.req.offsets[l];
    if (job.ctx_index < 0) begin
      job.ctx_index  = int'(request.req.tag.job);
      job.generation = int'(request.req.tag.gen);
    end else begin
      void'(tb_check(
          int'(request.req.tag.job) == job.ctx_index && int'(request.req.tag.gen) == job.generation,
          $sformatf(
              "%s sense %0d tag %h changes context or generation",
              job.describe(),
              n,
              request.req.tag)
      ));
    end
    if (!tb_check(
            n < job.result[RES_SENSES] || (job.race && n < job.alt_result[RES_SENSES]),
            $sformatf(
                "%s issued sense %0d, model expects %0d",
                job.describe(),
                n + 1,
                job.result[RES_SENSES])
        ))
      return;
    void'(tb_check(
        int'(request.req.tag.role) == int'(job.sense_roles[n]),
        $sformatf(
            "%s sense %0d role %0d, expected %0d",
            job.describe(),
            n,
            request.req.tag.role,
            job.sense_roles[n])
    ));
    /* verilator unroll_disable */
    for (int l = 0; l < CL_LEVELS; l++) begin
      cl_offset_t seen_offset;
      int seen_value;
      int expected_value;
      seen_offset = request.req.offsets[l];
      seen_value = int'(seen_offset);
      expected_value = int'(job.sense_offsets[n*CL_LEVELS+l]);
      void'(tb_check(
          seen_value == expected_value,
          $sformatf(
              "%s sense %0d level %0d offset %0d, expected %0d",
              job.describe(),
              n,
              l,
              seen_value,
              expected_value)
      ));
    end
  endtask

  // A stripe member sense: role 32 + m and zero offsets, once per member, issued by the
  // member's own job. Members may be requested in any order, so they are matched by role.
  task automatic handle_member_request(sense_request_t request, tb_job job, int member);
    /* verilator no_inline_task */
    int n;
    bit listed;
    job.senses_seen++;
    if (job.ctx_index < 0) begin
      job.ctx_index  = int'(request.req.tag.job);
      job.generation = int'(request.req.tag.gen);
    end
    void'(tb_check(
        int'(request.req.tag.job) == job.ctx_index && int'(request.req.tag.gen) == job.generation,
        $sformatf(
            "%s member %0d sense tag %h changes context or generation",
            job.describe(),
            member,
            request.req.tag)
    ));
    void'(tb_check_eq(
        int'(request.req.tag.role),
        int'(CL_ROLE_XOR_BASE) + member,
        $sformatf(
            "%s member %0d sense role", job.describe(), member)
    ));
    void'(tb_check(
        !job.member_seen[member], $sformatf("%s member %0d sensed twice", job.describe(), member)
    ));
    job.member_seen[member] = 1'b1;
    for (int l = 0; l < CL_LEVELS; l++)
      void'(tb_check_eq(
          int'(request.req.offsets[l]),
          0,
          $sformatf(
              "%s member %0d offset of level %0d", job.describe(), member, l)
      ));
    listed = 1'b0;
    for (n = 0; n < job.result[RES_SENSES]; n++)
      if (int'(job.sense_roles[n]) == int'(CL_ROLE_XOR_BASE) + member) listed = 1'b1;
    void'(tb_check(
        listed || job.aborted_check || job.members_ahead,
        $sformatf(
            "%s member %0d sensed, the model does not read it", job.describe(), member)
    ));
    if (list_error_checked(job))
      void'(tb_check(
          member < list_member[job.index],
          $sformatf(
              "%s member %0d sensed, from the failed list beat on (member %0d)",
              job.describe(),
              member,
              list_member[job.index])
      ));
  endtask

  // A response starts streaming: arm staging and load faults for its walk position
  task automatic handle_sense_start(sense_request_t request);
    /* verilator no_inline_task */
    longint unsigned key;
    longint unsigned lo;
    int ctx;
    tb_job job;
    stage_source_t source;
    ctx = int'(request.req.tag.job);
    key = addr_key(request.address);
    // A new generation starts only once every response of the last one has been staged,
    // so what is still pending of an older one (a failed sense) staged nothing
    if (ctx_gen[ctx] != int'(request.req.tag.gen)) begin
      ctx_gen[ctx] = int'(request.req.tag.gen);
      ctx_scratch[ctx] = -1;
      stage_unsure[ctx] = 0;
      /* verilator unroll_disable */
      for (int s = 0; s < CL_SLOTS_PER_JOB; s++) begin
        slot_state[ctx*CL_SLOTS_PER_JOB+s] = SLOT_FREE;
        slot_sourced[ctx*CL_SLOTS_PER_JOB+s] = 1'b0;
        slot_written[ctx*CL_SLOTS_PER_JOB+s] = '0;
        slot_read[ctx*CL_SLOTS_PER_JOB+s] = '0;
      end
      /* verilator unroll_disable */
      for (int i = stage_pending.size() - 1; i >= 0; i--)
      if (int'(stage_pending[i].request.req.tag.job) == ctx) stage_pending.delete(i);
    end

    source.request = request;
    source.faulted = !(request.fault inside {SENSE_GOOD, SENSE_DUPLICATE});
    source.job = live_by_addr.exists(key) ? live_by_addr[key] :
        member_owner.exists(key) ? member_owner[key] : -1;
    source.member = member_owner.exists(key) ? member_index[key] : -1;
    stage_pending.push_back(source);

    lo = longint'(cfg_staging_base) + longint'(ctx) * JOB_STAGING_BYTES;
    if (!live_by_addr.exists(key) && member_owner.exists(key)) begin
      int member;
      job = jobs[source.job];
      member = member_index[key];
      // Members of one job are staged side by side and decoded in list order, so a member's
      // staging error is tied to its own data and its load error to its own slot (armed
      // once the slot is staged)
      if (job.member_stage_error[member]) begin
        int beat;
        beat = rng.range(0, CL_CW_BEATS - 1);
        foreach (scratch_offsets[l]) scratch_offsets[l] = 0;
        void'(cl_tb_sense_read(
            int'(request.address.die),
            int'(request.address.block),
            int'(request.address.page),
            int'(request.address.page_type),
            int'(request.address.codeword),
            scratch_offsets,
            scratch_cw
        ));
        u_mem.add_data_rule(int'(CL_WR_CLIENT_SENSE), lo, lo + JOB_STAGING_BYTES, CW_BYTES, beat,
                            bytes_beat(scratch_cw, beat));
      end
      return;
    end
    if (source.job < 0) return;
    job = jobs[source.job];
    if (request.index < 64 && job.stage_error_mask[request.index]) begin
      u_mem.add_rule(1'b1, 0, lo, lo + JOB_STAGING_BYTES, rng.range(0, CwBursts - 1), 1, 1'b0);
      // The failed burst may come before the response has ended, so only the role of its
      // info is compared
      if (log_exact)
        expect_log_entry(LOG_BAG, CL_LOG_AXI_WRITE, 17'(request.req.tag.role), 17'h3F, null, request.req.tag.job,
                         request.req.tag.gen, $sformatf("staging write error of tag %h", request.req.tag));
    end
    // Only a read to be decoded has a decode input read of its staged copy
    if (request.index < 64 && job.load_error_mask[request.index] &&
        request.req.tag.role == CL_ROLE_READ) begin
      u_mem.add_rule(1'b0, 0, lo, lo + JOB_STAGING_BYTES, rng.range(0, CwBursts - 1), 1, rng.chance(
                     50));
      if (log_exact)
        expect_log_entry(LOG_BAG, CL_LOG_AXI_READ, '0, ~17'(2 ** CL_BANK_BITS - 1), null, request.req.tag.job,
                         request.req.tag.gen, $sformatf("staged load error of tag %h", request.req.tag));
    end
  endtask

  // Sense data of a response into scratch_cw
  task automatic read_source(sense_request_t request);
    /* verilator no_inline_task */
    byte offsets[CL_LEVELS];
    for (int l = 0; l < CL_LEVELS; l++) offsets[l] = request.req.offsets[l];
    void'(cl_tb_sense_read(
        int'(request.address.die),
        int'(request.address.block),
        int'(request.address.page),
        int'(request.address.page_type),
        int'(request.address.codeword),
        offsets,
        scratch_cw
    ));
  endtask

  // Stream beats of a response taken at the port so far
  function automatic int carried_beats(stage_source_t source);
    return u_sense.beats_taken.exists(source.request.serial) ?
        u_sense.beats_taken[source.request.serial] : 0;
  endfunction

  // Whether the buffer holds a response's sense data on the beats of a burst. A good response
  // must have carried every beat of the burst, because a write burst is issued only once its
  // data is held. A failed response ends after any number of stream beats, and what the block
  // writes in place of the 256-bit beats it never completed is not specified, so those are
  // only counted in uncarried. At least one beat must be compared, and bad is the first beat
  // that differs, or -1.
  task automatic burst_holds(input stage_source_t source, input int slot_index, input int beat0,
                             input int beats, output bit holds, output int uncarried,
                             output int bad);
    /* verilator no_inline_task */
    longint unsigned addr;
    int whole;
    int compared;
    whole = carried_beats(source) / 2;
    holds = 1'b0;
    uncarried = 0;
    bad = -1;
    compared = 0;
    if (!source.faulted && beat0 + beats > whole) return;
    read_source(source.request);
    addr = longint'(cfg_staging_base) + longint'(slot_index) * CW_BYTES;
    /* verilator unroll_disable */
    for (int b = beat0; b < beat0 + beats; b++) begin
      if (b >= whole) begin
        uncarried++;
        continue;
      end
      if (u_mem.read_beat(addr + 32 * b) != bytes_beat(scratch_cw, b)) begin
        bad = b;
        return;
      end
      compared++;
    end
    holds = compared > 0;
  endtask

  function automatic void flag_stage_mismatch(int slot_index, string message);
    stage_mismatches++;
    stage_mismatch_slot = slot_index;
    tb_fail(message);
  endfunction

  // A burst at beat 0 starts a new fill. The block stages responses in stream order and
  // stages every good response, but a failed one may stage nothing, so the fill belongs to
  // the oldest pending response of the context or to one behind failed ones. Behind a failed
  // response we take the first candidate, in stream order, that had carried the burst's
  // beats and whose data the burst holds, and a burst that holds none of them is flagged.
  // A failed first burst leaves no data to tie, so behind a failed response its fill is not
  // compared and one good response may be passed over next. The same holds after a flagged
  // fill.
  task automatic take_stage_source(int slot_index, axi_burst_t burst);
    /* verilator no_inline_task */
    int ctx;
    int candidates[$];
    int pick;
    int passed_good;
    stage_source_t oldest;
    ctx = slot_index / CL_SLOTS_PER_JOB;
    slot_sourced[slot_index] = 1'b0;
    /* verilator unroll_disable */
    for (int i = 0; i < stage_pending.size(); i++)
      if (int'(stage_pending[i].request.req.tag.job) == ctx) candidates.push_back(i);
    if (candidates.size() == 0) begin
      tb_fail($sformatf(
              "staging write 0x%08h to slot %0d of context %0d with no sense response of the context pending",
              burst.addr,
              slot_index % CL_SLOTS_PER_JOB,
              ctx
              ));
      return;
    end
    oldest = stage_pending[candidates[0]];

    pick = 0;
    if ((oldest.faulted || stage_unsure[ctx] > 0) && !burst.fail) begin
      pick = -1;
      passed_good = 0;
      /* verilator unroll_disable */
      for (int c = 0; c < candidates.size(); c++) begin
        bit holds;
        int uncarried;
        int bad;
        burst_holds(stage_pending[candidates[c]], slot_index, 0, burst.len + 1, holds, uncarried,
                    bad);
        if (holds) begin
          pick = c;
          break;
        end
        if (!stage_pending[candidates[c]].faulted && ++passed_good > stage_unsure[ctx]) break;
      end
    end

    if (pick < 0) begin
      flag_stage_mismatch(slot_index, $sformatf(
                          "staging write 0x%08h len %0d to slot %0d of context %0d holds the data of none of its pending responses (oldest tag %h, %s, %0d stream beats carried)",
                          burst.addr,
                          burst.len,
                          slot_index % CL_SLOTS_PER_JOB,
                          ctx,
                          oldest.request.req.tag,
                          oldest.faulted ? "failed" : "good",
                          carried_beats(oldest)
                          ));
      stage_unsure[ctx] = 1;
      stage_pending.delete(candidates[0]);
      return;
    end

    if (oldest.faulted && !burst.fail) stage_behind_failed++;
    slot_source[slot_index] = stage_pending[candidates[pick]];
    slot_sourced[slot_index] = !(burst.fail && (oldest.faulted || stage_unsure[ctx] > 0));
    stage_unsure[ctx] = (burst.fail && oldest.faulted) ? 1 : 0;
    /* verilator unroll_disable */
    for (int c = pick; c >= 0; c--) stage_pending.delete(candidates[c]);
  endtask

  // A fill whose slot is never loaded (a failed response, or the scratch slot) is compared
  // burst by burst as it is written, because a later fill may overwrite it
  task automatic check_fill_burst(int slot_index, int beat0, int beats);
    /* verilator no_inline_task */
    stage_source_t source;
    bit holds;
    int uncarried;
    int bad;
    source = slot_source[slot_index];
    burst_holds(source, slot_index, beat0, beats, holds, uncarried, bad);
    stage_uncarried += uncarried;
    // A burst wholly past the beats of a failed response holds nothing to compare
    if (!holds && uncarried == beats) return;
    if (!holds) begin
      flag_stage_mismatch(slot_index, $sformatf(
                          "staging slot %0d of context %0d, burst of beats %0d to %0d: beat %0d is not the sense data of tag %h (%s, %0d stream beats carried)",
                          slot_index % CL_SLOTS_PER_JOB,
                          slot_index / CL_SLOTS_PER_JOB,
                          beat0,
                          beat0 + beats - 1,
                          bad,
                          source.request.req.tag,
                          source.faulted ? "failed" : "good",
                          carried_beats(source)
                          ));
      slot_sourced[slot_index] = 1'b0;
      return;
    end
    stage_bursts_compared++;
    checks_passed++;
  endtask

  // Compare a fully staged slot with the sense data of the response it was staged from;
  // member is the stripe member whose read the slot holds, or -1
  task automatic check_staged(input int slot_index, output int member);
    /* verilator no_inline_task */
    int ctx;
    longint unsigned addr;
    stage_source_t source;
    ctx = slot_index / CL_SLOTS_PER_JOB;
    source = slot_source[slot_index];
    member = source.member;
    read_source(source.request);
    addr = longint'(cfg_staging_base) + longint'(slot_index) * CW_BYTES;
    /* verilator unroll_disable */
    for (int b = 0; b < CL_CW_BEATS; b++) begin
      logic [255:0] seen;
      logic [255:0] expected;
      seen = u_mem.read_beat(addr + 32 * b);
      expected = bytes_beat(scratch_cw, b);
      if (seen != expected) begin
        flag_stage_mismatch(slot_index, $sformatf(
                            "staging slot %0d of context %0d beat %0d differs from the sense data of tag %h",
                            slot_index % CL_SLOTS_PER_JOB,
                            ctx,
                            b,
                            source.request.req.tag
                            ));
        return;
      end
    end
    stage_last_checked = source;
    checks_passed++;
  endtask

  // A data-out burst is issued only once its beats were read out and checked, so each beat
  // is the payload's, whether the job ends DELIVERED or is stopped after the burst
  task automatic check_out_burst(tb_job job, longint unsigned first, int beats);
    /* verilator no_inline_task */
    int beat0;
    bit model_payload;
    beat0 = int'((first - longint'(job.out_addr)) / 32);
    model_payload = job.result[RES_PAYLOAD_WRITTEN] != 0 ||
        (job.race && job.alt_result[RES_PAYLOAD_WRITTEN] != 0);
    /* verilator unroll_disable */
    for (int b = 0; b < beats; b++) begin
      logic [255:0] seen;
      logic [255:0] expected;
      seen = u_mem.read_beat(first + 32 * b);
      for (int i = 0; i < 32; i++)
        expected[8*i+:8] = model_payload ? job.payload[32*(beat0+b)+i] : job.original[32*(beat0+b)+i];
      if (seen != expected) begin
        tb_fail($sformatf("%s: data-out beat %0d (write 0x%08h) is not the payload's",
                          job.describe(), beat0 + b, first));
        return;
      end
    end
    checks_passed++;
  endtask

  // The planted fault: every burst of the fill overwritten with the donor's beats
  task automatic plant_stage_fault(axi_burst_t burst);
    /* verilator no_inline_task */
    longint unsigned offset;
    int slot_index;
    int beat0;
    if (!burst.write || burst.id != int'(CL_WR_CLIENT_SENSE) || burst.fail) return;
    if (burst.addr < longint'(cfg_staging_base) || burst.addr >= staging_end()) return;
    offset = burst.addr - longint'(cfg_staging_base);
    slot_index = int'(offset / CW_BYTES);
    beat0 = int'((offset % CW_BYTES) / 32);
    if (stage_fault_slot < 0 && beat0 == 0 && slot_index / CL_SLOTS_PER_JOB == stage_fault_ctx &&
        slot_index % CL_SLOTS_PER_JOB != ScratchSlot) begin
      stage_fault_slot = slot_index;
      stage_fault_behind_failed = 1'b0;
      /* verilator unroll_disable */
      foreach (stage_pending[i]) begin
        if (int'(stage_pending[i].request.req.tag.job) == stage_fault_ctx) begin
          stage_fault_behind_failed = stage_pending[i].faulted;
          break;
        end
      end
    end
    if (slot_index != stage_fault_slot) return;
    read_source(stage_fault_donor);
    for (int b = beat0; b <= beat0 + burst.len && b < CL_CW_BEATS; b++)
      u_mem.write_beat(longint'(cfg_staging_base) + longint'(slot_index) * CW_BYTES + 32 * b,
                       bytes_beat(scratch_cw, b));
    if (beat0 + burst.len + 1 >= CL_CW_BEATS) begin
      stage_fault_ctx  = -1;
      stage_fault_done = 1'b1;
    end
  endtask

  // Every burst the buffer saw, checked against the live jobs and the staging slots
  task automatic handle_burst(axi_burst_t burst);
    /* verilator no_inline_task */
    longint unsigned first;
    longint unsigned last;
    int beats;
    beats = burst.len + 1;
    first = burst.addr;
    last  = burst.addr + longint'(beats * 32);

    if (burst.write && burst.id == int'(CL_WR_CLIENT_SENSE)) begin
      longint unsigned offset;
      int slot_index;
      int beat0;
      int ctx;
      int member;
      bit scratch_fill;
      stage_source_t source;
      if (first < longint'(cfg_staging_base) || last > staging_end()) begin
        tb_fail($sformatf(
                "staging write 0x%08h len %0d outside the staging region", burst.addr, burst.len));
        return;
      end
      offset = first - longint'(cfg_staging_base);
      slot_index = int'(offset / CW_BYTES);
      beat0 = int'((offset % CW_BYTES) / 32);
      ctx = slot_index / CL_SLOTS_PER_JOB;
      if (beat0 + beats > CL_CW_BEATS) begin
        tb_fail($sformatf("staging write 0x%08h len %0d straddles two slots", burst.addr, burst.len
                ));
        return;
      end
      if (slot_state[slot_index] == SLOT_STAGED) begin
        tb_fail($sformatf(
                "staging slot %0d of context %0d overwritten before its load (write 0x%08h)",
                slot_index % CL_SLOTS_PER_JOB,
                ctx,
                burst.addr
                ));
      end
      // A fill writes its slot in order from beat 0, so a burst at beat 0 starts a new fill
      // and drops what is left of an unfinished one (a member given back on a failure, or
      // the response of a stopped job)
      if (beat0 == 0) begin
        take_stage_source(slot_index, burst);
        slot_state[slot_index] = SLOT_FILLING;
        slot_written[slot_index] = '0;
        slot_read[slot_index] = '0;
      end
      if (!slot_sourced[slot_index]) begin
        slot_state[slot_index] = SLOT_UNTRACKED;
        return;
      end
      source = slot_source[slot_index];
      scratch_fill = source.request.req.tag.role != CL_ROLE_READ &&
          source.request.req.tag.role < CL_ROLE_XOR_BASE;
      if ((scratch_fill || source.faulted) && !burst.fail) begin
        check_fill_burst(slot_index, beat0, beats);
        if (!slot_sourced[slot_index]) begin
          slot_state[slot_index] = SLOT_UNTRACKED;
          return;
        end
      end

      // Sweep and soft senses share the job's scratch slot, which is never loaded
      if (scratch_fill) begin
        int scratch;
        scratch = slot_index % CL_SLOTS_PER_JOB;
        ctx_scratch[ctx] = scratch;
        void'(tb_check(
            scratch == ScratchSlot,
            $sformatf(
                "context %0d stages role %0d into slot %0d, not the scratch slot %0d",
                ctx,
                source.request.req.tag.role,
                scratch,
                ScratchSlot)
        ));
        slot_state[slot_index] = SLOT_UNTRACKED;
        scratch_writes++;
        return;
      end
      void'(tb_check(
          slot_index % CL_SLOTS_PER_JOB != ScratchSlot,
          $sformatf(
              "context %0d stages a read to be decoded into the scratch slot (write 0x%08h)",
              ctx,
              burst.addr)
      ));
      if (burst.fail || source.faulted) slot_state[slot_index] = SLOT_UNTRACKED;
      if (slot_state[slot_index] != SLOT_FILLING) return;
      if (source.job >= 0 && jobs[source.job].stage_cycle == 0)
        jobs[source.job].stage_cycle = cycle;

      for (int b = 0; b < beats; b++) slot_written[slot_index][beat0+b] = 1'b1;
      if (&slot_written[slot_index]) begin
        slot_state[slot_index] = SLOT_STAGED;
        staged_slots++;
        check_staged(slot_index, member);
        if (member >= 0 && source.job >= 0 && jobs[source.job].member_load_error[member]) begin
          longint unsigned slot_addr;
          slot_addr = longint'(cfg_staging_base) + longint'(slot_index) * CW_BYTES;
          u_mem.add_rule(1'b0, int'(CL_RD_CLIENT_LOAD), slot_addr, slot_addr + CW_BYTES, rng.range(
                         0, CwBursts - 1), 1, rng.chance(50));
        end
      end
      return;
    end

    if (burst.write && burst.id == int'(CL_WR_CLIENT_POST)) begin
      longint unsigned index;
      int owner;
      index = first / 32;
      owner = out_owner.exists(index) ? out_owner[index] : -1;
      /* verilator unroll_disable */
      for (int b = 0; b < beats; b++) begin
        if (!out_owner.exists(index + b) || out_owner[index+b] != owner) owner = -2;
      end
      if (owner < 0) begin
        tb_fail($sformatf(
                "data-out write 0x%08h len %0d is not inside one live job's output region",
                burst.addr,
                burst.len
                ));
        return;
      end
      jobs[owner].out_beats += beats;
      if (!burst.fail) check_out_burst(jobs[owner], first, beats);
      // An abort may stop data out after some of its bursts
      if (jobs[owner].result[RES_PAYLOAD_WRITTEN] == 0 && !jobs[owner].aborted_check &&
          !jobs[owner].race) begin
        tb_fail($sformatf(
                "%s: data-out write 0x%08h although the job is not delivered (model: %s)",
                jobs[owner].describe(),
                burst.addr,
                status_name(
                    jobs[owner].result[RES_STATUS]
                )
                ));
      end
      return;
    end

    if (!burst.write && burst.id == int'(CL_RD_CLIENT_LOAD)) begin
      if (first >= longint'(cfg_staging_base) && last <= staging_end()) begin
        longint unsigned offset;
        int slot_index;
        int beat0;
        int member;
        offset = first - longint'(cfg_staging_base);
        slot_index = int'(offset / CW_BYTES);
        beat0 = int'((offset % CW_BYTES) / 32);
        if (beat0 + beats > CL_CW_BEATS) begin
          tb_fail($sformatf("staging read 0x%08h len %0d straddles two slots", burst.addr, burst.len
                  ));
          return;
        end
        if (slot_state[slot_index] == SLOT_UNTRACKED) return;
        // A restart loads the slot again; it must still hold the read it was staged with
        if (slot_state[slot_index] == SLOT_LOADED) begin
          reloaded_slots++;
          slot_state[slot_index] = SLOT_STAGED;
          slot_read[slot_index]  = '0;
          check_staged(slot_index, member);
        end
        if (slot_state[slot_index] != SLOT_STAGED) begin
          tb_fail($sformatf(
                  "decode input read 0x%08h of staging slot %0d (context %0d) that is not fully staged",
                  burst.addr,
                  slot_index % CL_SLOTS_PER_JOB,
                  slot_index / CL_SLOTS_PER_JOB
                  ));
          return;
        end
        if (burst.fail) begin
          slot_state[slot_index] = SLOT_UNTRACKED;
          return;
        end
        for (int b = 0; b < beats; b++) slot_read[slot_index][beat0+b] = 1'b1;
        if (&slot_read[slot_index]) begin
          slot_state[slot_index] = SLOT_LOADED;
          loaded_slots++;
        end
        return;
      end
      if (hard_owner.exists(first / 32) && jobs[hard_owner[first/32]].load_cycle == 0)
        jobs[hard_owner[first/32]].load_cycle = cycle;
      /* verilator unroll_disable */
      for (int b = 0; b < beats; b++) begin
        if (!hard_owner.exists(first / 32 + b)) begin
          tb_fail($sformatf(
                  "decode input read 0x%08h len %0d outside every live input and the staging region",
                  burst.addr,
                  burst.len
                  ));
          return;
        end
      end
      return;
    end

    // Stripe list reads stay inside a live job's list
    if (!burst.write && burst.id == int'(CL_RD_CLIENT_XOR) && CL_XOR_EN) begin
      /* verilator unroll_disable */
      for (int b = 0; b < beats; b++) begin
        if (!list_owner.exists(first / 32 + b)) begin
          tb_fail(
              $sformatf(
              "stripe list read 0x%08h len %0d outside every live job's list", burst.addr, burst.len
              ));
          return;
        end
      end
      return;
    end

    tb_fail($sformatf(
            "%s burst with id %0d at 0x%08h: no client of this build uses it",
            burst.write ? "write" : "read",
            burst.id,
            burst.addr
            ));
  endtask

  function automatic bit soft_role(cl_role_t role);
    return role >= CL_ROLE_SOFT_CENTER && role <= CL_ROLE_SOFT_PLUS2;
  endfunction

  function automatic int tag_key(cl_tag_t tag);
    return int'({tag.job, tag.gen});
  endfunction

  function automatic void note_soft_request(sense_request_t request);
    int key;
    int holding;
    if (!soft_role(request.req.tag.role)) return;
    key = tag_key(request.req.tag);
    soft_pending[key] = soft_pending.exists(key) ? soft_pending[key] + 1 : 1;
    holding = 0;
    foreach (soft_pending[k]) if (soft_pending[k] > 0) holding++;
    if (holding > soft_jobs_max) soft_jobs_max = holding;
    void'(tb_check(
        holding <= int'(CL_SOFT_SLOTS),
        $sformatf(
            "%0d jobs have soft senses outstanding at once, with %0d soft slots (tag %h)",
            holding,
            CL_SOFT_SLOTS,
            request.req.tag)
    ));
  endfunction

  function automatic void note_response_end(response_end_t ending);
    int key;
    if (ending.request < 0 || !soft_role(ending.tag.role)) return;
    key = tag_key(ending.tag);
    if (soft_pending.exists(key) && soft_pending[key] > 0) soft_pending[key]--;
    soft_end_time[ending.tag.job] = ending.at;
    soft_end_role[ending.tag.job] = ending.tag.role;
  endfunction

  always @(posedge clk) begin
    cycle++;
    note_request_port();
    while (u_sense.request_log.size() != 0) begin
      sense_request_t request;
      request = u_sense.request_log.pop_front();
      note_soft_request(request);
      handle_sense_request(request);
    end
    while (u_sense.start_log.size() != 0) handle_sense_start(u_sense.start_log.pop_front());
    while (u_sense.end_log.size() != 0) begin
      response_end_t ending;
      ending = u_sense.end_log.pop_front();
      note_response_end(ending);
      expect_sense_log(ending);
    end
    while (u_mem.burst_log.size() != 0) begin
      axi_burst_t burst;
      burst = u_mem.burst_log.pop_front();
      if (stage_fault_ctx >= 0) plant_stage_fault(burst);
      handle_burst(burst);
    end
  end

  always @(posedge clk) begin
    if ((m_axi_bvalid && m_axi_bready && m_axi_bresp[1]) || (m_axi_rvalid && m_axi_rready && m_axi_rresp[1]))
      log_axi_error_cycle = cycle;
  end

  // Decoder start is taken at cl_top's own engine start handshake (a hierarchical reference,
  // used for the soft read latency and the order of decodes in soft_first only)
  always @(posedge clk) begin
    if (rst_n && |(u_dut.eng_start_valid & u_dut.eng_start_ready)) begin
      eng_starts++;
      eng_start_cycles.push_back(cycle);
      eng_start_times.push_back($realtime);
      if (eng_start_times.size() > 64) void'(eng_start_times.pop_front());
    end
  end

  // Columns of the engines' output passes, at cl_top's dec_out handshake (a hierarchical
  // reference, used to time an output buffer error)
  int dec_out_columns;

  always @(posedge clk) begin
    if (rst_n) dec_out_columns += $countones(u_dut.dec_out_valid & u_dut.dec_out_ready);
  end

  // Error log scoreboard
  function automatic void expect_log_entry(log_stream_e stream, cl_log_code_e code, logic [16:0] info,
                                           logic [16:0] info_mask, tb_job job, cl_job_t job_field,
                                           cl_gen_t gen, string what);
    cl_log_t value;
    cl_log_t mask;
    tb_log_entry entry;
    value.code = code;
    value.info = info;
    value.job = job_field;
    value.gen = gen;
    mask = '1;
    mask.info = info_mask;
    entry = new(value, mask, job, what);
    log_expected[stream].push_back(entry);
  endfunction

  // Code 11: the byte address written, job and generation 0
  function automatic void expect_refusal_log(logic [15:0] addr);
    if (!log_exact) return;
    if ((log_sense_end_cycle != 0 && cycle <= log_sense_end_cycle + 8) ||
        (log_axi_error_cycle != 0 && cycle <= log_axi_error_cycle + 8))
      log_refusals_close++;
    expect_log_entry(LOG_REGS, CL_LOG_REG_REFUSED, 17'(addr), '1, null, '0, '0,
                     $sformatf("refused write to 0x%04h", addr));
  endfunction

  // Codes 0 to 2 from a response's end: the status of the last beat, the beats, the role,
  // and the job and generation of the tag. A good response of a job that waits for it logs
  // nothing.
  function automatic void expect_sense_log(response_end_t ending);
    cl_log_code_e code;
    logic [16:0] info;
    if (!log_exact) return;
    if (ending.request < 0) code = CL_LOG_SENSE_TAG;
    else if (ending.status != CL_SENSE_OK) code = CL_LOG_SENSE_FAIL;
    else if (ending.beats != int'(CL_SENSE_BEATS)) code = CL_LOG_SENSE_LENGTH;
    else return;
    if (log_sense_end_cycle != 0 && cycle <= log_sense_end_cycle + 4) log_sense_ends_close++;
    log_sense_end_cycle = cycle;
    info = '0;
    info[16:15] = 2'(ending.status);
    info[14:6] = 9'((ending.beats > 511) ? 511 : ending.beats);
    info[5:0] = ending.tag.role;
    expect_log_entry(LOG_SENSE_ENDS, code, info, '1, null, ending.tag.job, ending.tag.gen,
                     $sformatf("response with tag %h, status %0d, %0d beats", ending.tag, ending.status,
                               ending.beats));
  endfunction

  // Code 7: one bit per failed descriptor check
  function automatic logic [16:0] descriptor_checks(logic [31:0] words[8]);
    logic [16:0] checks;
    logic [5:0] steps;
    checks = '0;
    steps = words[0][21:16];
    checks[0] = |words[0][31:22] || |words[1][31:10] || |words[2][31:28] || |words[6][31:5] || |words[7];
    checks[1] = words[1][7:6] == 2'd3;
    checks[2] = steps == '0;
    checks[3] = |words[4][4:0];
    checks[4] = steps[STEP_HARD] && |words[3][4:0];
    checks[5] = CL_XOR_EN && steps[STEP_XOR] && (|words[5][4:0] || words[6][4:0] == '0);
    return checks;
  endfunction

  // Entries of a job's own faults that the ports tie to the job: a bad descriptor, an erased
  // page with the zero count of its read (from the ones disparity of the completion), an AXI
  // error on its HARD input (code 4) or on data out (code 3), whose info is a bank, and its
  // miscorrections. The corrected bits are known only of a miscorrection that ended the
  // job, and the shortened bit of none.
  function automatic void expect_job_log(tb_job job);
    if (!log_exact) return;
    /* verilator unroll_disable */
    for (int m = 0; m < job.result[RES_MISCORRECTIONS]; m++) begin
      bit known;
      known = job.result[RES_MISCORRECTIONS] == 1 && job.result[RES_REASON] == int'(CL_REASON_MISCORRECTION) &&
              job.result[RES_STATUS] == int'(CL_STATUS_UNCORRECTABLE);
      expect_log_entry(LOG_BAG, CL_LOG_MISCORRECTION, 17'(job.result[RES_CORRECTED] & 16'hFFFF),
                       known ? 17'hFFFF : 17'h0, job, '0, '0, {"miscorrection of ", job.describe()});
    end
    if (job.result[RES_STATUS] == int'(CL_STATUS_ERASED))
      expect_log_entry(LOG_BAG, CL_LOG_ERASED, 17'((int'(CL_N) - job.result[RES_DISPARITY]) / 2), '1, job, '0, '0,
                       {"erased page of ", job.describe()});
    if (job.result[RES_STATUS] == int'(CL_STATUS_BAD_DESCRIPTOR)) begin
      expect_log_entry(LOG_DESCRIPTORS, CL_LOG_BAD_DESCRIPTOR, descriptor_checks(job.words), '1, job, '0, '0,
                       {"bad descriptor of ", job.describe()});
      return;
    end
    if (job.hard_load_error)
      expect_log_entry(LOG_BAG, CL_LOG_AXI_READ, '0, ~17'(2 ** CL_BANK_BITS - 1), job, '0, '0,
                       {"HARD input read error of ", job.describe()});
    if (list_member.exists(job.index))
      expect_log_entry(LOG_BAG, CL_LOG_AXI_READ, 17'(list_member[job.index]), 17'h1F, job, '0,
                       '0, {"stripe list read error of ", job.describe()});
    if (job.out_write_error)
      expect_log_entry(LOG_BAG, CL_LOG_AXI_WRITE, '0, ~17'(2 ** CL_BANK_BITS - 1), job, '0, '0,
                       {"data-out write error of ", job.describe()});
  endfunction

  function automatic int log_expected_left();
    int count;
    count = 0;
    foreach (log_expected[s]) count += log_expected[s].size();
    return count;
  endfunction

  function automatic string log_heads();
    string text;
    text = "";
    foreach (log_expected[s]) begin
      if (log_expected[s].size() != 0)
        text = {text, $sformatf("\n  stream %0d (%0d left): %s", s, log_expected[s].size(),
                                log_expected[s][0].describe())};
    end
    return text;
  endfunction

  // One ERRLOG_DATA value: the next entry of one stream, or any entry of the bag
  function automatic void take_log_entry(logic [31:0] data, string where);
    cl_log_t entry;
    entry = data[30:0];
    log_popped[entry.code]++;
    if (!data[31]) begin
      tb_fail($sformatf("%s: ERRLOG_DATA 0x%08h not valid", where, data));
      return;
    end
    for (int s = 0; s < LogStreams; s++) begin
      if (s == int'(LOG_BAG)) begin
        foreach (log_expected[s][i]) begin
          if (log_expected[s][i].accepts(data)) begin
            log_expected[s].delete(i);
            log_entries_matched++;
            log_matched[s]++;
            void'(tb_check(1'b1, where));
            return;
          end
        end
      end else if (log_expected[s].size() != 0 && log_expected[s][0].accepts(data)) begin
        void'(log_expected[s].pop_front());
        log_entries_matched++;
        log_matched[s]++;
        void'(tb_check(1'b1, where));
        return;
      end
    end
    for (int s = 0; s < LogStreams; s++) begin
      foreach (log_expected[s][i]) begin
        if (log_expected[s][i].accepts(data)) begin
          tb_fail({$sformatf("%s: ERRLOG_DATA 0x%08h (code %0d job %0d gen %0d info 0x%05h)", where, data,
                             entry.code, entry.job, entry.gen, entry.info),
                   $sformatf(" is entry %0d of stream %0d, ahead of its order:%s", i, s, log_heads())});
          log_expected[s].delete(i);
          return;
        end
      end
    end
    tb_fail($sformatf("%s: ERRLOG_DATA 0x%08h (code %0d job %0d gen %0d info 0x%05h) matches no expected entry:%s",
                      where, data, entry.code, entry.job, entry.gen, entry.info, log_heads()));
  endfunction

  // Read the whole log once its sources are quiet and nothing was popped since they
  // logged. Up to 64 expected entries must all be held and the overflow bit clear; with
  // more, the log holds 64 and the overflow bit is set, and the entries left over were
  // dropped. Nothing is written after a drop while nothing is popped, so a stream keeps
  // only entries ahead of its first dropped one, which the match in order checks.
  task automatic drain_log_exact(string where);
    /* verilator no_inline_task */
    logic [31:0] value;
    int expected;
    int held;
    expected = log_expected_left();
    reg_read(CL_REG_ERRLOG_COUNT, value);
    held = int'(value[6:0]);
    if (expected <= int'(CL_ERRLOG_ENTRIES)) begin
      void'(tb_check_eq(value[6:0], expected, {where, ": ERRLOG_COUNT entries"}));
      void'(tb_check_eq(value[31], 0, {where, ": ERRLOG_COUNT overflow without a drop"}));
    end else begin
      void'(tb_check_eq(value[6:0], CL_ERRLOG_ENTRIES, {where, ": ERRLOG_COUNT entries of a full log"}));
      void'(tb_check_eq(value[31], 1, $sformatf("%s: ERRLOG_COUNT overflow with %0d entries dropped", where,
                                                expected - int'(CL_ERRLOG_ENTRIES))));
    end
    /* verilator unroll_disable */
    for (int i = 0; i < held; i++) begin
      reg_read(CL_REG_ERRLOG_DATA, value);
      take_log_entry(value, $sformatf("%s, entry %0d of %0d", where, i, held));
    end
    regbus::read_check(CL_REG_ERRLOG_DATA, 0, '1, {where, ": ERRLOG_DATA of an empty log"});
    regbus::read_check(CL_REG_ERRLOG_COUNT, 0, 32'h7F, {where, ": ERRLOG_COUNT once drained"});
    if (expected > int'(CL_ERRLOG_ENTRIES)) begin
      void'(tb_check_eq(log_expected_left(), expected - int'(CL_ERRLOG_ENTRIES),
                        {where, ": expected entries left over as dropped"}));
      log_entries_dropped += log_expected_left();
    end else if (log_expected_left() != 0) begin
      tb_fail($sformatf("%s: %0d expected entries never logged:%s", where, log_expected_left(), log_heads()));
    end
    $display("%s: %0d entries read and matched, %0d dropped", where, held,
             expected > held ? expected - held : 0);
    foreach (log_expected[s]) log_expected[s].delete();
  endtask

  // Register helpers
  task automatic reg_write(logic [15:0] addr, logic [31:0] data);
    /* verilator no_inline_task */
    regbus::write(addr, data);
  endtask

  task automatic reg_read(logic [15:0] addr, output logic [31:0] data);
    /* verilator no_inline_task */
    regbus::read(addr, data);
  endtask

  task automatic set_iter_limit(int value);
    /* verilator no_inline_task */
    reg_write(CL_REG_ITER_LIMIT, 32'(value));
    cfg_iter_limit = value;
  endtask

  task automatic set_retry_limit(int value);
    /* verilator no_inline_task */
    reg_write(CL_REG_RETRY_LIMIT, 32'(value));
    cfg_retry_limit = value;
  endtask

  task automatic set_retry_length(int lower, int middle, int upper);
    /* verilator no_inline_task */
    reg_write(CL_REG_RETRY_LENGTH, {10'd0, 6'(upper), 2'd0, 6'(middle), 2'd0, 6'(lower)});
    cfg_retry_length[0] = lower;
    cfg_retry_length[1] = middle;
    cfg_retry_length[2] = upper;
  endtask

  task automatic set_erased_threshold(int value);
    /* verilator no_inline_task */
    reg_write(CL_REG_ERASED_THRESHOLD, 32'(value));
    cfg_erased_threshold = value;
  endtask

  task automatic set_steps(int soft_step, int sweep_step);
    /* verilator no_inline_task */
    reg_write(CL_REG_STEPS, {16'd0, 8'(sweep_step), 8'(soft_step)});
    cfg_soft_step  = soft_step;
    cfg_sweep_step = sweep_step;
  endtask

  task automatic set_retry_entry(int page_type, int entry, byte offsets[CL_LEVELS]);
    /* verilator no_inline_task */
    logic [31:0] word0;
    logic [31:0] word1;
    for (int l = 0; l < 4; l++) word0[8*l+:8] = offsets[l];
    word1 = '0;
    for (int l = 4; l < CL_LEVELS; l++) word1[8*(l-4)+:8] = offsets[l];
    reg_write(retry_addr(page_type, entry, 0), word0);
    reg_write(retry_addr(page_type, entry, 1), word1);
    for (int l = 0; l < CL_LEVELS; l++) retry_shadow[page_type][entry*CL_LEVELS+l] = offsets[l];
  endtask

  task automatic set_history(int group, int page_type, int entry);
    /* verilator no_inline_task */
    reg_write(history_addr(group, page_type), 32'(entry));
    history_shadow[3*group+page_type] = CL_HISTORY_EN ? (entry & 31) : 0;
  endtask

  task automatic set_llr(int die, int page_type, int mode, int values[8]);
    /* verilator no_inline_task */
    reg_write(llr_addr(die, page_type, mode), llr_word(values));
    for (int i = 0; i < 8; i++) llr_shadow[die][page_type][8*mode+i] = 8'(values[i]);
  endtask

  // Reset values of the shadow state
  function automatic void shadow_reset();
    cfg_iter_limit = 20;
    cfg_retry_limit = 8;
    cfg_retry_length = '{1, 1, 1};
    cfg_erased_threshold = 256;
    cfg_soft_step = 4;
    cfg_sweep_step = 2;
    cfg_restart_limit = 2;
    cfg_staging_base = '0;
    foreach (retry_shadow[t, i]) retry_shadow[t][i] = 0;
    /* verilator unroll_disable */
    for (int d = 0; d < CL_DIES; d++) begin
      /* verilator unroll_disable */
      for (int t = 0; t < CL_PAGE_TYPES; t++) begin
        /* verilator unroll_disable */
        for (int m = 0; m < 3; m++) begin
          logic [31:0] word;
          word = cl_llr_default(cl_llr_mode_e'(m));
          for (int i = 0; i < 8; i++) llr_shadow[d][t][8*m+i] = byte'($signed(word[4*i+:4]));
        end
      end
    end
    foreach (history_shadow[i]) history_shadow[i] = 0;
  endfunction

  // Abandon every live job and forget the block's state
  function automatic void scoreboard_reset();
    /* verilator unroll_disable */
    foreach (jobs[i]) begin
      if (jobs[i].submitted && !jobs[i].completed) jobs[i].abandoned = 1'b1;
    end
    live_by_tag.delete();
    live_by_addr.delete();
    stopped_by_addr.delete();
    member_owner.delete();
    member_index.delete();
    list_owner.delete();
    list_member.delete();
    list_burst.delete();
    list_whole.delete();
    list_decerr.delete();
    list_rule.delete();
    list_prefix.delete();
    list_record_needed.delete();
    list_logs.delete();
    list_pinned_member = -1;
    cpl_written_by.delete();
    out_owner.delete();
    hard_owner.delete();
    slot_owner.delete();
    live_count = 0;
    completions = 0;
    desc_tail = 0;
    desc_head_seen = 0;
    cpl_head = 0;
    /* verilator unroll_disable */
    for (int s = 0; s < SlotCount; s++) begin
      slot_state[s] = SLOT_FREE;
      slot_sourced[s] = 1'b0;
      slot_written[s] = '0;
      slot_read[s] = '0;
    end
    /* verilator unroll_disable */
    for (int c = 0; c < CL_JOBS; c++) begin
      ctx_gen[c] = -1;
      stage_unsure[c] = 0;
      ctx_scratch[c] = -1;
    end
    soft_pending.delete();
    stage_pending.delete();
    foreach (expect_log[i]) expect_log[i] = 0;
    expect_miscorrections = 0;
    expect_decodes = 0;
    expect_decodes_slack = 0;
    expect_miscorrections_slack = 0;
    foreach (log_slack[i]) log_slack[i] = 0;
    foreach (log_popped[i]) log_popped[i] = 0;
    expect_restarts = 0;
    expect_timeouts = 0;
    expect_aborts = 0;
    expect_corrected_bits = 0;
    foreach (expect_delivered_step[i]) expect_delivered_step[i] = 0;
    foreach (expect_mem_corrected[i]) begin
      expect_mem_corrected[i] = 0;
      expect_mem_uncorrected[i] = 0;
      expect_mem_uncorrected_slack[i] = 0;
    end
    expect_mem_uncorrected_shared = 0;
    doubles_open.delete();
    doubles_taken = 0;
    doubles_found = 0;
    doubles_stopped = 0;
    log_internal_free = 1'b0;
    mem_corrected_loose = 1'b0;
    refused_writes = 0;
    log_exact = 1'b0;
    foreach (log_expected[i]) begin
      log_expected[i].delete();
      log_matched[i] = 0;
    end
    log_entries_matched = 0;
    log_entries_dropped = 0;
    log_sense_end_cycle = 0;
    log_axi_error_cycle = 0;
    log_sense_ends_close = 0;
    log_refusals_close = 0;
    sense_failed_base = u_sense.failed_sent;
    sense_length_base = u_sense.length_errors_sent;
    sense_spurious_base = u_sense.spurious_sent;
    mem_write_fail_base = u_mem.failed_writes.size();
    mem_read_fail_base = u_mem.failed_read_bursts;
    mem_read_beat_fail_base = u_mem.failed_read_beats;
    u_mem.clear_rules();
    reset_epoch++;
  endfunction

  task automatic assert_reset();
    /* verilator no_inline_task */
    @(posedge clk);
    #0.4;
    rst_n = 1'b0;
  endtask

  task automatic release_reset();
    /* verilator no_inline_task */
    @(posedge clk);
    #0.7;
    rst_n = 1'b1;
  endtask

  task automatic reset_dut();
    /* verilator no_inline_task */
    assert_reset();
    repeat (5) @(posedge clk);
    scoreboard_reset();
    shadow_reset();
    release_reset();
    repeat (4) @(posedge clk);
  endtask

  // Base configuration of the job tests
  task automatic configure(int iter_limit);
    /* verilator no_inline_task */
    cfg_staging_base = 32'h2000_0000 + 32 * 32'(rng.range(0, 127));
    reg_write(CL_REG_STAGING_BASE, cfg_staging_base);
    set_iter_limit(iter_limit);
    reg_write(CL_REG_IRQ_MASK, 32'h1);
    reg_write(CL_REG_CTRL, 32'h1);
  endtask

  // NAND wordline for a job: its own wordline in the requested history group
  function automatic nand_addr_t new_address(int group, int page_type, int codeword);
    nand_addr_t address;
    int count;
    count = group_next[group]++;
    address.die = 6'(rng.range(0, CL_DIES - 1));
    address.block = {4'(rng.range(0, 15)), 8'(group), 4'(count)};
    address.page = 12'(count >> 4);
    address.page_type = 2'(page_type);
    address.codeword = 2'(codeword);
    return address;
  endfunction

  // A history slot that no live job holds. Live jobs never share a (block group, page type)
  // slot, so a job starts its walk from the entry the shadow holds at launch; a slot is
  // reused only after the completion of its last job has been read, by which time the
  // block has written the entry back.
  function automatic int free_group(int page_type);
    /* verilator unroll_disable */
    for (int attempt = 0; attempt < 4096; attempt++) begin
      int group;
      group = rng.range(0, CL_HISTORY_GROUPS - 1);
      if (!slot_owner.exists(3 * group + page_type)) return group;
    end
    return -1;
  endfunction

  task automatic create_job_now(tb_job job, nand_addr_t address, int step_mask, cw_kind_e kind,
                                real retention, real disturb);
    /* verilator no_inline_task */
    job.tag = 16'(next_tag);
    next_tag = (next_tag + 1) & 16'hFFFF;
    job.address = address;
    job.kind = kind;
    job.aged = retention != 0.0 || disturb != 0.0;
    foreach (scratch_kinds[i])
      scratch_kinds[i] = (kind == CW_ERASED) ? int'(CW_ERASED) : int'(CW_NORMAL);
    if (kind == CW_BAD_CRC) scratch_kinds[4*address.page_type+address.codeword] = int'(CW_BAD_CRC);
    if (cl_tb_program(
            int'(address.die),
            int'(address.block),
            int'(address.page),
            scratch_kinds,
            retention,
            disturb
        ) != 0)
      $fatal(
          1,
          "NAND model refused to program die %0d block %0d page %0d",
          address.die,
          address.block,
          address.page
      );
    void'(cl_tb_payload(
        int'(address.die),
        int'(address.block),
        int'(address.page),
        int'(address.page_type),
        int'(address.codeword),
        job.original
    ));

    job.hard_addr = alloc_buffer(CW_BYTES);
    job.out_addr  = alloc_buffer(PAYLOAD_BYTES);
    job.words[0]  = {10'd0, 6'(step_mask), job.tag};
    job.words[1]  = {22'd0, address.codeword, address.page_type, address.die};
    job.words[2]  = {4'd0, address.page, address.block};
    job.words[3]  = job.hard_addr;
    job.words[4]  = job.out_addr;
    job.words[5]  = '0;
    job.words[6]  = '0;
    job.words[7]  = '0;

    // The failed read is the sense at zero offsets
    foreach (scratch_offsets[l]) scratch_offsets[l] = 0;
    void'(cl_tb_sense_read(
        int'(address.die),
        int'(address.block),
        int'(address.page),
        int'(address.page_type),
        int'(address.codeword),
        scratch_offsets,
        scratch_cw
    ));
    /* verilator unroll_disable */
    for (int b = 0; b < CL_CW_BEATS; b++)
      u_mem.write_beat(longint'(job.hard_addr) + 32 * b, bytes_beat(scratch_cw, b));
    u_mem.fill(longint'(job.out_addr), PAYLOAD_BYTES, OutFill);
  endtask

  // Expected outcome from the ladder model, with the configuration as it is now. A list
  // error goes to the model on its planned record, or on record list_record when given.
  task automatic expect_job(tb_job job, int list_record = -1);
    /* verilator no_inline_task */
    int page_type;
    int history_index_value;
    byte unsigned hard_bytes[CW_BYTES];
    byte retry_flat[CL_PAGE_TYPES * CL_RETRY_ENTRIES * CL_LEVELS];
    byte llr_flat[CL_DIES * CL_PAGE_TYPES * 3 * CL_SOFT_INDICES];
    int extra[X_WORDS];
    for (int w = 0; w < 8; w++) job.desc_words[w] = job.words[w];
    foreach (extra[i]) extra[i] = 0;
    extra[X_RESTART_LIMIT] = cfg_restart_limit;
    if (job.list_error)
      extra[X_LIST_ERROR] = 1 + ((list_record >= 0) ? list_record :
                                 list_member.exists(job.index) ? list_member[job.index] : 0);
    extra[X_MEMBER_SENSE_FAIL] = int'(job.member_sense_fail);
    extra[X_MEMBER_STAGE_ERROR] = int'(job.member_stage_error);
    extra[X_MEMBER_LOAD_ERROR] = int'(job.member_load_error);
    extra[X_MEM_EVENTS] = job.mem_events;
    extra[X_MEM_DECODE] = job.mem_decode;
    extra[X_MEM_KIND] = job.mem_kind;
    extra[X_MEM_STOP_ITERATIONS] = job.mem_stop_iterations;
    extra[X_ABORT_AT] = job.abort_at;
    extra[X_ABORT_INDEX] = job.abort_index;
    extra[X_ABORT_STATUS] = job.abort_status;
    extra[X_MEMBERS] = job.members.size();
    foreach (job.members[m]) begin
      extra[X_MEMBER0+5*m]   = int'(job.members[m].die);
      extra[X_MEMBER0+5*m+1] = int'(job.members[m].block);
      extra[X_MEMBER0+5*m+2] = int'(job.members[m].page);
      extra[X_MEMBER0+5*m+3] = int'(job.members[m].page_type);
      extra[X_MEMBER0+5*m+4] = int'(job.members[m].codeword);
    end
    page_type = int'(job.words[1][7:6]);
    if (page_type > 2) page_type = 0;
    foreach (retry_shadow[t, i]) retry_flat[t*CL_RETRY_ENTRIES*CL_LEVELS+i] = retry_shadow[t][i];
    foreach (llr_shadow[d, t, i])
      llr_flat[(d*CL_PAGE_TYPES+t)*3*CL_SOFT_INDICES+i] = llr_shadow[d][t][i];
    history_index_value = 3 * int'(job.words[2][11:4]) + page_type;
    job.history_start   = history_shadow[history_index_value];
    /* verilator unroll_disable */
    for (int b = 0; b < CL_CW_BEATS; b++) begin
      logic [255:0] beat;
      beat = u_mem.read_beat(longint'(job.hard_addr) + 32 * b);
      for (int i = 0; i < 32; i++) hard_bytes[32*b+i] = beat[8*i+:8];
    end
    if (cl_tb_ladder(
            job.desc_words,
            cfg_iter_limit,
            cfg_retry_limit,
            cfg_retry_length,
            cfg_erased_threshold,
            cfg_soft_step,
            cfg_sweep_step,
            job.history_start,
            int'(CL_HISTORY_EN),
            int'(CL_XOR_EN),
            retry_flat,
            llr_flat,
            hard_bytes,
            int'(job.hard_load_error),
            longint'(job.sense_fail_mask),
            longint'(job.stage_error_mask),
            longint'(job.load_error_mask),
            int'(job.out_write_error),
            extra,
            job.result,
            job.payload,
            job.sense_offsets,
            job.sense_roles
        ) != 0)
      $fatal(1, "ladder model failed for %s", job.describe());
  endtask

  // Wait for room, post the descriptor and ring the doorbell
  task automatic post_descriptor(tb_job job);
    /* verilator no_inline_task */
    int entry;
    logic [31:0] head;
    while (((desc_tail - desc_head_seen) & 127) >= RING_ENTRIES) begin
      reg_read(CL_REG_DESC_HEAD, head);
      desc_head_seen = int'(head[6:0]);
      if (((desc_tail - desc_head_seen) & 127) >= RING_ENTRIES) repeat (64) @(posedge clk);
    end
    entry = desc_tail % RING_ENTRIES;
    /* verilator unroll_disable */
    for (int w = 0; w < 8; w++) reg_write(CL_REG_DESC_RING + 16'(32 * entry + 4 * w), job.words[w]);
    desc_tail = (desc_tail + 1) & 127;
    reg_write(CL_REG_DESC_TAIL, 32'(desc_tail));
  endtask

  // First member of each burst of a stripe list, split as the reader splits it: at most 16
  // records, never across a 4 KB boundary
  function automatic void list_bursts(tb_job job, output int starts[$]);
    longint unsigned addr;
    int member;
    int count;
    starts.delete();
    addr = longint'(job.list_addr);
    member = 0;
    count = job.members.size();
    while (member < count) begin
      int length;
      starts.push_back(member);
      length = int'((4096 - addr % 4096) / 32);
      if (length > 16) length = 16;
      if (length > count - member) length = count - member;
      member += length;
      addr += 32 * longint'(length);
    end
  endfunction

  // Where the list read fails. The one draw a list error has always taken decides between a
  // whole failed burst and a single failed beat, half each, and the rest of it picks the
  // burst, the beat and its response, so a longer list fails in any of its bursts.
  function automatic void plan_list_error(tb_job job);
    longint unsigned draw;
    int starts[$];
    int burst;
    int length;
    draw = rng.next64();
    list_bursts(job, starts);
    if (list_pinned_member >= 0) begin
      list_whole[job.index] = 1'b0;
      list_member[job.index] = list_pinned_member;
      list_decerr[job.index] = list_pinned_decerr;
      list_rule[job.index] = -1;
      list_burst[job.index] = 0;
      foreach (starts[b]) if (starts[b] <= list_pinned_member) list_burst[job.index] = b;
      list_pinned_member = -1;
      return;
    end
    list_whole[job.index] = (draw % 100) >= 50;
    draw /= 100;
    burst = int'(draw % longint'(starts.size()));
    draw /= longint'(starts.size());
    length = ((burst + 1 < starts.size()) ? starts[burst+1] : job.members.size()) - starts[burst];
    list_burst[job.index] = burst;
    list_member[job.index] = starts[burst] +
        (list_whole[job.index] ? 0 : int'(draw % longint'(length)));
    draw /= longint'(length);
    list_decerr[job.index] = draw[0];
    list_rule[job.index] = -1;
  endfunction

  // The model's runs with the error on each record ahead of the planned one whose member
  // the planned run senses, and one with the error past the list. The job keeps the planned
  // run.
  task automatic list_error_prefixes(tb_job job);
    /* verilator no_inline_task */
    int saved[RES_FIELDS];
    byte saved_offsets[SENSES_MAX * CL_LEVELS];
    byte unsigned saved_roles[SENSES_MAX];
    byte unsigned saved_payload[PAYLOAD_BYTES];
    int runs;
    saved = job.result;
    saved_offsets = job.sense_offsets;
    saved_roles = job.sense_roles;
    saved_payload = job.payload;
    runs = 0;
    for (int n = 0; n < saved[RES_SENSES]; n++)
      if (int'(saved_roles[n]) >= int'(CL_ROLE_XOR_BASE)) runs++;
    list_prefix[job.index].delete();
    /* verilator unroll_disable */
    for (int k = 0; k < runs; k++) begin
      expect_job(job, k);
      foreach (job.result[i]) list_prefix[job.index].push_back(job.result[i]);
    end
    foreach (saved[i]) list_prefix[job.index].push_back(saved[i]);
    expect_job(job, job.members.size());
    list_record_needed[job.index] = 1'b0;
    foreach (saved[i]) if (job.result[i] != saved[i]) list_record_needed[job.index] = 1'b1;
    job.result = saved;
    job.sense_offsets = saved_offsets;
    job.sense_roles = saved_roles;
    job.payload = saved_payload;
  endtask

  // A list error that launch placed and the scoreboard checks: not taken over by a test
  // that stops the job or places the error itself
  function automatic bit list_error_checked(tb_job job);
    return job.list_error && !job.aborted_check && !job.race && list_member.exists(job.index);
  endfunction

  function automatic longint unsigned list_beat_addr(tb_job job);
    return longint'(job.list_addr) + 32 * longint'(list_member[job.index]);
  endfunction

  // Register the job with the models and the scoreboard, then submit it
  task automatic launch_now(tb_job job);
    /* verilator no_inline_task */
    longint unsigned key;
    int slot;
    if (job.list_error && job.members.size() != 0) plan_list_error(job);
    if (job.race) begin
      int stopped[RES_FIELDS];
      expect_job(job);
      stopped = job.result;
      job.abort_at = ABORT_NONE;
      expect_job(job);
      job.alt_result = job.result;
      job.result = stopped;
    end else begin
      expect_job(job);
      if (list_member.exists(job.index)) list_error_prefixes(job);
    end
    key = addr_key(job.address);
    if (live_by_addr.exists(key))
      $fatal(1, "%s shares its NAND address with a live job", job.describe());
    live_by_tag[int'(job.tag)] = job.index;
    live_by_addr[key] = job.index;
    slot = 3 * int'(job.address.block[11:4]) + int'(job.address.page_type);
    if (slot_owner.exists(slot))
      $fatal(1, "%s shares its history slot with a live job", job.describe());
    slot_owner[slot] = job.index;
    job.group_slot   = slot;
    for (int b = 0; b < CL_PAYLOAD_BEATS; b++) out_owner[longint'(job.out_addr)/32+b] = job.index;
    if (job.result[RES_STATUS] != int'(CL_STATUS_BAD_DESCRIPTOR) && job.words[0][16 + STEP_HARD]) begin
      for (int b = 0; b < CL_CW_BEATS; b++) hard_owner[longint'(job.hard_addr)/32+b] = job.index;
    end
    u_sense.set_plan(job.address, job.sense_faults);
    foreach (job.members[m]) begin
      longint unsigned member_key;
      sense_fault_e member_plan[$];
      member_key = addr_key(job.members[m]);
      if (live_by_addr.exists(member_key) || member_owner.exists(member_key))
        $fatal(1, "%s member %0d shares its NAND address with a live job", job.describe(), m);
      member_owner[member_key] = job.index;
      member_index[member_key] = m;
      member_plan.delete();
      if (job.member_sense_fail[m]) member_plan.push_back(SENSE_FAIL_MID);
      u_sense.set_plan(job.members[m], member_plan);
    end
    if (job.members.size() != 0) begin
      for (int b = 0; b < job.members.size(); b++)
      list_owner[longint'(job.list_addr)/32+b] = job.index;
      if (job.list_error) begin
        if (list_whole[job.index]) begin
          list_rule[job.index] = u_mem.rules.size();
          u_mem.add_rule(1'b0, int'(CL_RD_CLIENT_XOR), longint'(job.list_addr),
                         longint'(job.list_addr) + 32 * job.members.size(),
                         list_burst[job.index], 1, 1'b0);
        end else begin
          u_mem.add_read_beat_rule(int'(CL_RD_CLIENT_XOR), list_beat_addr(job),
                                   list_decerr[job.index] ? RESP_DECERR : RESP_SLVERR);
        end
        tb_note($sformatf("%s: list read fails on the record of member %0d (%s of burst %0d)",
                          job.describe(), list_member[job.index],
                          list_whole[job.index] ? "every beat" : "one beat", list_burst[job.index]));
      end
    end
    if (job.hard_load_error)
      u_mem.add_rule(1'b0, int'(CL_RD_CLIENT_LOAD), longint'(job.hard_addr),
                     longint'(job.hard_addr) + CW_BYTES, rng.range(0, CwBursts - 1), 1, rng.chance(
                     50));
    if (job.out_write_error)
      u_mem.add_rule(1'b1, int'(CL_WR_CLIENT_POST), longint'(job.out_addr),
                     longint'(job.out_addr) + PAYLOAD_BYTES, rng.range(0, CL_PAYLOAD_BEATS / 16 - 1
                     ), 1, 1'b0);
    job.submitted = 1'b1;
    job.submit_cycle = cycle;
    live_count++;
    expect_job_log(job);
    tb_note($sformatf(
            "launch %s: model %s step %0d reason %0d senses %0d",
            job.describe(),
            status_name(
                job.result[RES_STATUS]
            ),
            job.result[RES_LAST_STEP],
            job.result[RES_REASON],
            job.result[RES_SENSES]
            ));
    post_descriptor(job);
  endtask

  // Job creation and launch run in one process, in call order, so their bodies exist once
  tb_service   service_queue[$];
  int unsigned service_next;
  int unsigned service_done;

  initial begin
    service_next = 0;
    service_done = 0;
    forever begin
      tb_service command;
      wait (service_queue.size() != 0);
      command = service_queue.pop_front();
      if (command.launch) launch_now(command.job);
      else
        create_job_now(command.job, command.address, command.step_mask, command.kind,
                       command.retention_mv, command.disturb_mv);
      service_done++;
    end
  end

  task automatic run_service(tb_service command);
    /* verilator no_inline_task */
    int unsigned ticket;
    ticket = service_next++;
    service_queue.push_back(command);
    wait (service_done > ticket);
  endtask

  // Program the wordline and prepare a job; faults and descriptor tweaks go in before launch
  task automatic create_job(output tb_job job, input nand_addr_t address, input int step_mask,
                            input cw_kind_e kind, input bit aged, input real retention = -1.0,
                            input real disturb = 0.0);
    /* verilator no_inline_task */
    tb_service command;
    job = new(jobs.size());
    jobs.push_back(job);
    command = new();
    command.launch = 1'b0;
    command.job = job;
    command.address = address;
    command.step_mask = step_mask;
    command.kind = kind;
    command.aged = aged;
    command.retention_mv = (retention >= 0.0) ? retention : (aged ? aged_retention_mv : 0.0);
    command.disturb_mv = disturb;
    run_service(command);
  endtask

  // Expect, register and post one job
  task automatic launch(tb_job job);
    /* verilator no_inline_task */
    tb_service command;
    command = new();
    command.launch = 1'b1;
    command.job = job;
    run_service(command);
  endtask


  // Completion fields that an abort leaves as they stand
  task automatic check_fields(cl_cpl_t cpl, tb_job job, string who);
    /* verilator no_inline_task */
    void'(tb_check_eq(cpl.iterations, job.result[RES_ITERATIONS], {who, " iterations"}));
    void'(tb_check(
        int'(cpl.iterations_total) >= job.result[RES_ITERATIONS_TOTAL] &&
            int'(cpl.iterations_total) <= job.result[RES_ITERATIONS_TOTAL] + job.total_slack,
        $sformatf(
            "%s iterations in total %0d, expected %0d to %0d",
            who,
            cpl.iterations_total,
            job.result[RES_ITERATIONS_TOTAL],
            job.result[RES_ITERATIONS_TOTAL] + job.total_slack)
    ));

    void'(tb_check_eq(cpl.corrected_bits, job.result[RES_CORRECTED], {who, " corrected bits"}));
    void'(tb_check_eq(cpl.retry_reads, job.result[RES_RETRY_READS], {who, " retry reads"}));
    void'(tb_check_eq(cpl.ones_disparity, job.result[RES_DISPARITY], {who, " ones disparity"}));
    void'(tb_check_eq($signed(cpl.offset0), job.result[RES_OFFSET0+0], {who, " offset 0"}));
    void'(tb_check_eq($signed(cpl.offset1), job.result[RES_OFFSET0+1], {who, " offset 1"}));
    void'(tb_check_eq($signed(cpl.offset2), job.result[RES_OFFSET0+2], {who, " offset 2"}));
    void'(tb_check_eq($signed(cpl.offset3), job.result[RES_OFFSET0+3], {who, " offset 3"}));
    void'(tb_check_eq($signed(cpl.offset4), job.result[RES_OFFSET0+4], {who, " offset 4"}));
    void'(tb_check_eq($signed(cpl.offset5), job.result[RES_OFFSET0+5], {who, " offset 5"}));
    void'(tb_check_eq($signed(cpl.offset6), job.result[RES_OFFSET0+6], {who, " offset 6"}));
    void'(tb_check_eq(cpl.retry_entry, job.result[RES_RETRY_ENTRY], {who, " retry entry"}));
    if (job.members_ahead)
      void'(tb_check(
          job.senses_seen >= job.result[RES_SENSES] && job.senses_seen <= job.members.size(),
          $sformatf(
              "%s: %0d sense requests, expected %0d to %0d",
              who,
              job.senses_seen,
              job.result[RES_SENSES],
              job.members.size())
      ));
    else void'(tb_check_eq(job.senses_seen, job.result[RES_SENSES], {who, " sense requests"}));
  endtask

  // Fields of a completion against run k of a list error plan
  function automatic bit list_run_matches(cl_cpl_t cpl, int prefix[$], int k);
    int base;
    base = k * RES_FIELDS;
    return int'(cpl.iterations) == prefix[base+RES_ITERATIONS] &&
        int'(cpl.iterations_total) == prefix[base+RES_ITERATIONS_TOTAL] &&
        int'(cpl.corrected_bits) == prefix[base+RES_CORRECTED] &&
        int'(cpl.retry_reads) == prefix[base+RES_RETRY_READS] &&
        int'(cpl.ones_disparity) == prefix[base+RES_DISPARITY] &&
        int'($signed(cpl.offset0)) == prefix[base+RES_OFFSET0] &&
        int'($signed(cpl.offset1)) == prefix[base+RES_OFFSET0+1] &&
        int'($signed(cpl.offset2)) == prefix[base+RES_OFFSET0+2] &&
        int'($signed(cpl.offset3)) == prefix[base+RES_OFFSET0+3] &&
        int'($signed(cpl.offset4)) == prefix[base+RES_OFFSET0+4] &&
        int'($signed(cpl.offset5)) == prefix[base+RES_OFFSET0+5] &&
        int'($signed(cpl.offset6)) == prefix[base+RES_OFFSET0+6] &&
        int'(cpl.retry_entry) == prefix[base+RES_RETRY_ENTRY];
  endfunction

  // A job whose stripe list read failed. Its senses other than the members' are the model's.
  // The block decodes members in list order until it takes the error, so the completion
  // must be that of one model run, in its fields and its reason, whose members were all
  // sensed: a run with the error moved to an earlier record (STRIPE), or the planned run,
  // which gives the reason of a member failure ahead of the record when that came first.
  // While no list read has carried the failed record, the block cannot have taken the
  // error, so only the planned run fits, and it must not need the record.
  task automatic check_list_completion(cl_cpl_t cpl, tb_job job, string who, output int matched);
    /* verilator no_inline_task */
    int runs;
    int others;
    int members_seen;
    int limit;
    runs = list_prefix[job.index].size() / RES_FIELDS - 1;
    others = job.result[RES_SENSES] - runs;
    members_seen = $countones(job.member_seen);
    limit = job.members_ahead ? list_member[job.index] : runs;
    void'(tb_check(
        job.senses_seen - members_seen == others,
        $sformatf(
            "%s: %0d sense requests besides its members, the model issues %0d",
            who,
            job.senses_seen - members_seen,
            others)
    ));
    void'(tb_check(
        members_seen <= limit,
        $sformatf(
            "%s: %0d members sensed, at most %0d of the %0d listed ahead of the failed record may be",
            who,
            members_seen,
            limit,
            list_member[job.index])
    ));

    // Run k senses members 0 to k - 1
    matched = -1;
    for (int k = 0; k <= runs && matched < 0; k++) begin
      bit [31:0] needed;
      needed = (32'd1 << k) - 1;
      if ((job.member_seen & needed) == needed && list_run_matches(cpl, list_prefix[job.index], k)
          && int'(cpl.reason) == list_prefix[job.index][k*RES_FIELDS+RES_REASON])
        matched = k;
    end
    void'(tb_check(
        matched >= 0,
        $sformatf(
            "%s: reason %0d, iterations %0d, total %0d, corrected bits %0d, ones disparity %0d with members %b sensed match no model run with 0 to %0d members (with %0d: reason %0d, %0d, %0d, %0d, %0d)",
            who,
            cpl.reason,
            cpl.iterations,
            cpl.iterations_total,
            cpl.corrected_bits,
            cpl.ones_disparity,
            job.member_seen,
            runs,
            runs,
            job.result[RES_REASON],
            job.result[RES_ITERATIONS],
            job.result[RES_ITERATIONS_TOTAL],
            job.result[RES_CORRECTED],
            job.result[RES_DISPARITY])
    ));
    if (!list_error_fired(job)) begin
      bit [31:0] needed;
      bit planned;
      needed = (32'd1 << runs) - 1;
      planned = (job.member_seen & needed) == needed &&
          list_run_matches(cpl, list_prefix[job.index], runs) &&
          int'(cpl.reason) == list_prefix[job.index][runs*RES_FIELDS+RES_REASON];
      void'(tb_check(
          !list_record_needed[job.index],
          $sformatf(
              "%s completed before a list read carried the failed record of member %0d, which the model's run needs",
              who,
              list_member[job.index])
      ));
      void'(tb_check(
          planned,
          $sformatf(
              "%s: no list read carried the failed record, so the completion must be the member failure's (reason %0d, iterations %0d, total %0d, corrected bits %0d, ones disparity %0d, members 0 to %0d sensed), not reason %0d, %0d, %0d, %0d, %0d with members %b sensed",
              who,
              job.result[RES_REASON],
              job.result[RES_ITERATIONS],
              job.result[RES_ITERATIONS_TOTAL],
              job.result[RES_CORRECTED],
              job.result[RES_DISPARITY],
              runs - 1,
              cpl.reason,
              cpl.iterations,
              cpl.iterations_total,
              cpl.corrected_bits,
              cpl.ones_disparity,
              job.member_seen)
      ));
      if (planned) matched = runs;
    end
    progress($sformatf(
             "%s: list read failed on the record of member %0d (%s of burst %0d, %s), %0d members sensed, fields of %0d decoded, reason %0d",
             who, list_member[job.index], list_whole[job.index] ? "every beat" : "one beat",
             list_burst[job.index], list_error_fired(job) ? "requested" : "not requested",
             members_seen, matched, cpl.reason));
  endtask

  // Whether the planned list error was answered on the bus, which logs its code 4 entry
  function automatic bit list_error_fired(tb_job job);
    if (list_whole[job.index])
      return list_rule[job.index] < u_mem.rules.size() &&
          u_mem.rules[list_rule[job.index]].count == 0;
    return !u_mem.read_beat_rule_armed(list_beat_addr(job));
  endfunction

  // A double-bit flip whose job is not known: it may be counted twice and logged twice, and
  // its stopped decode may be counted
  function automatic void double_slack(int memory);
    expect_mem_uncorrected_slack[memory] += 2;
    log_slack[CL_LOG_MEM_UNCORRECTED] += 2;
    expect_decodes_slack++;
  endfunction

  // A completion with one or two restarts more than the model: find the open double-bit
  // flips and the decode of the job they hit, trying each in turn, and take that run of the
  // model. Two flips can meet in one decode when it runs long, for example near the end of a
  // run with few jobs left. A stopped attempt ran an unknown number of iterations, up to the
  // limit.
  //
  // Flips in different memories can explain the same completion, because the model only
  // knows a decode memory from the output buffer. Every choice is tried, a decode memory is
  // taken ahead of the output buffer since its iteration range holds the other's, and when
  // the choices differ in memory the count is checked over all memories, not in one.
  task automatic match_double(tb_job job, cl_cpl_t cpl);
    /* verilator no_inline_task */
    int saved[RES_FIELDS];
    int decodes;
    int extra;
    int found;
    int chosen_first;
    int chosen_second;
    int chosen_decode;
    bit chosen_out;
    bit [7:0] memories;
    bit [7:0] chosen_memories;
    saved   = job.result;
    decodes = saved[RES_DECODES];
    extra   = int'(cpl.restarts) - saved[RES_RESTARTS];
    found = 0;
    memories = '0;
    chosen_first = 0;
    chosen_second = 0;
    chosen_decode = 0;
    chosen_out = 1'b0;
    /* verilator unroll_disable */
    for (int first = 0; first < doubles_open.size(); first++) begin
      /* verilator unroll_disable */
      for (int second = (extra == 2) ? first + 1 : first; second < ((extra == 2) ? doubles_open.size() : first + 1);
           second++) begin
        bit all_out;
        all_out = doubles_open[first] == int'(CL_MEM_OUT) && doubles_open[second] == int'(CL_MEM_OUT);
        /* verilator unroll_disable */
        for (int d = 0; d < decodes; d++) begin
          job.mem_events = extra;
          job.mem_kind = all_out ? MEM_FAULT_OUT : MEM_FAULT_DECODE;
          job.mem_decode = d;
          job.mem_stop_iterations = 0;
          job.abort_at = ABORT_NONE;
          expect_job(job);
          if (int'(cpl.status) == job.result[RES_STATUS] &&
              int'(cpl.last_step) == job.result[RES_LAST_STEP] &&
              int'(cpl.reason) == job.result[RES_REASON] &&
              int'(cpl.restarts) == job.result[RES_RESTARTS] &&
              int'(cpl.iterations) == job.result[RES_ITERATIONS] &&
              int'(cpl.corrected_bits) == job.result[RES_CORRECTED]) begin
            memories[doubles_open[first]] = 1'b1;
            memories[doubles_open[second]] = 1'b1;
            if (found == 0 || (chosen_out && !all_out)) begin
              chosen_first = first;
              chosen_second = second;
              chosen_decode = d;
              chosen_out = all_out;
            end
            found++;
            break;
          end
        end
      end
    end
    if (found == 0) begin
      job.mem_events = 0;
      job.mem_target2 = -1;
      job.result = saved;
      return;
    end
    // The model runs once more with the choice, so the payload and sense lists are its own
    job.mem_kind = chosen_out ? MEM_FAULT_OUT : MEM_FAULT_DECODE;
    job.mem_decode = chosen_decode;
    job.mem_target = doubles_open[chosen_first];
    job.mem_target2 = (extra == 2) ? doubles_open[chosen_second] : -1;
    expect_job(job);
    job.total_slack = chosen_out ? 0 : extra * cfg_iter_limit;
    chosen_memories = '0;
    chosen_memories[job.mem_target] = 1'b1;
    if (extra == 2) chosen_memories[job.mem_target2] = 1'b1;
    if (memories != chosen_memories) job.mem_choices = memories;
    tb_note($sformatf("%s took %0d double-bit flips (memories %0d and %0d) at decode %0d, memories %b possible",
                      job.describe(), extra, job.mem_target, job.mem_target2, chosen_decode, memories));
    if (extra == 2) doubles_open.delete(chosen_second);
    doubles_open.delete(chosen_first);
    doubles_found += extra;
  endtask

  // Completion checks
  task automatic check_completion(logic [31:0] words[8]);
    /* verilator no_inline_task */
    cl_cpl_t cpl;
    tb_job   job;
    string   who;
    int      failed_before;
    int      list_run;
    failed_before = checks_failed;
    list_run = -1;
    cpl = {words[7], words[6], words[5], words[4], words[3], words[2], words[1], words[0]};
    if (!live_by_tag.exists(int'(cpl.desc_tag))) begin
      tb_fail($sformatf(
              "completion with tag 0x%04h (context %0d, status %s): no live job has this tag",
              cpl.desc_tag,
              cpl.job,
              status_name(
                  int'(cpl.status)
              )
              ));
      return;
    end
    job = jobs[live_by_tag[int'(cpl.desc_tag)]];
    // Software may give live jobs the same tag; the context of their sense tags tells them apart
    if (job.ctx_index >= 0 && job.ctx_index != int'(cpl.job)) begin
      /* verilator unroll_disable */
      foreach (jobs[i]) begin
        if (jobs[i].submitted && !jobs[i].completed && !jobs[i].abandoned &&
            jobs[i].tag == cpl.desc_tag && jobs[i].ctx_index == int'(cpl.job)) begin
          job = jobs[i];
          break;
        end
      end
    end
    who = job.describe();
    completions++;
    // An abort racing the end of the job: either the job stopped, or it ended as if the
    // abort had not come; an abort and an expiry in the same cycle may give either status
    if (job.race) begin
      if (cpl.status inside {CL_STATUS_TIMEOUT, CL_STATUS_ABORTED} &&
          (job.race_any_stop || int'(cpl.status) == job.result[RES_STATUS])) begin
        // A stop at an unknown point is compared with the whole run of the model
        if (job.race_loose) job.result = job.alt_result;
        job.result[RES_STATUS] = int'(cpl.status);
        job.aborted_check = 1'b1;
        job.race_stopped = 1'b1;
      end else begin
        job.result = job.alt_result;
        job.aborted_check = 1'b0;
      end
    end
    // A restart the model does not have may come from an open double-bit flip of the mix
    if (!job.aborted_check && int'(cpl.restarts) > job.result[RES_RESTARTS] &&
        int'(cpl.restarts) <= job.result[RES_RESTARTS] + 2 &&
        doubles_open.size() >= int'(cpl.restarts) - job.result[RES_RESTARTS])
      match_double(job, cpl);
    if (doubles_open.size() != 0 && job.race_loose && job.race_stopped &&
        int'(cpl.restarts) > job.result[RES_RESTARTS]) begin
      job.result[RES_RESTARTS]++;
      double_slack(doubles_open.pop_front());
      doubles_stopped++;
    end
    job.completed = 1'b1;
    job.completed_ctx = int'(cpl.job);
    job.done_cycle = take_written();

    tb_note($sformatf("completion of %s: %s, context %0d", who, status_name(int'(cpl.status)), cpl.job));
    void'(tb_check_eq(cpl.status, job.result[RES_STATUS], {who, " status"}));
    if (job.race_loose && job.race_stopped) begin
      void'(tb_check(
          cpl.last_step != CL_STEP_NONE && job.words[0][16+cpl.last_step] &&
              int'(cpl.last_step) <= job.result[RES_LAST_STEP],
          $sformatf(
              "%s stopped at step %0d, not a step the model reaches (%0d)",
              who,
              cpl.last_step,
              job.result[RES_LAST_STEP])
      ));
      void'(tb_check(
          int'(cpl.miscorrections) <= job.result[RES_MISCORRECTIONS] &&
              int'(cpl.restarts) <= job.result[RES_RESTARTS],
          {
            who, " stopped with more miscorrections or restarts than the whole run"
          }
      ));
    end else begin
      void'(tb_check_eq(cpl.last_step, job.result[RES_LAST_STEP], {who, " last step"}));
      if (!list_error_checked(job))
        void'(tb_check_eq(cpl.reason, job.result[RES_REASON], {who, " reason"}));
      void'(tb_check_eq(
          cpl.miscorrections, job.result[RES_MISCORRECTIONS], {who, " miscorrections"}
      ));
      void'(tb_check_eq(cpl.restarts, job.result[RES_RESTARTS], {who, " restarts"}));
    end
    if (job.aborted_check) begin
      void'(tb_check(
          job.senses_seen <= job.result[RES_SENSES],
          $sformatf(
              "%s: %0d sense requests, the model issues %0d up to the abort",
              who,
              job.senses_seen,
              job.result[RES_SENSES])
      ));
      // Data out stops before its next burst, so any number of whole bursts may have been
      // written, up to the whole payload; each was checked as it was written
      if (job.stop_fields) check_fields(cpl, job, who);
    end else if (list_error_checked(job)) begin
      check_list_completion(cpl, job, who, list_run);
    end else begin
      check_fields(cpl, job, who);
    end
    if (job.ctx_index >= 0) begin
      void'(tb_check_eq(cpl.job, job.ctx_index, {who, " job context against its sense tags"}));
    end
    void'(tb_check_eq(
        u_mem.writes_open(longint'(job.out_addr), longint'(job.out_addr) + PAYLOAD_BYTES), 0,
        {who, " data-out bursts without their response at the completion"}));
    void'(tb_check(
        {cpl.reserved0c, cpl.reserved0, cpl.reserved0a, cpl.reserved0b, cpl.reserved1, cpl.reserved5,
                    cpl.reserved6, cpl.reserved7} == '0,
        {
          who, " reserved completion bits set"
        }
    ));
    if (!job.aborted_check && job.result[RES_STATUS] == int'(CL_STATUS_DELIVERED) &&
        cpl.status == CL_STATUS_DELIVERED) begin
      int mismatch;
      mismatch = -1;
      /* verilator unroll_disable */
      for (int b = 0; b < CL_PAYLOAD_BEATS; b++) begin
        logic [255:0] beat;
        beat = u_mem.read_beat(longint'(job.out_addr) + 32 * b);
        for (int i = 0; i < 32; i++) scratch_payload[32*b+i] = beat[8*i+:8];
      end
      /* verilator unroll_disable */
      for (int i = 0; i < PAYLOAD_BYTES; i++) begin
        if (scratch_payload[i] != job.payload[i] && mismatch < 0) mismatch = i;
      end
      void'(tb_check(
          mismatch < 0,
          $sformatf(
              "%s delivered payload differs from the model at byte %0d", who, mismatch)
      ));
      void'(tb_check(
          cl_tb_crc32(
              scratch_payload, PAYLOAD_BYTES
          ) == cl_tb_crc32(
              job.original, PAYLOAD_BYTES
          ),
          {
            who, " delivered payload fails zlib crc32 against the encoded payload"
          }
      ));
      // A readout stopped by a double-bit error rewrites the payload after its restart
      if (job.mem_events != 0 && (job.mem_kind == MEM_FAULT_OUT || job.mem_choices[CL_MEM_OUT]))
        void'(tb_check(
            job.out_beats >= CL_PAYLOAD_BEATS,
            $sformatf(
                "%s: %0d data-out beats written", who, job.out_beats)
        ));
      else void'(tb_check_eq(job.out_beats, CL_PAYLOAD_BEATS, {who, " data-out beats written"}));
    end else if (!job.aborted_check && job.result[RES_STATUS] != int'(CL_STATUS_DELIVERY_ERROR)) begin
      void'(tb_check_eq(job.out_beats, 0,
                        {who, " data-out beats written for a job that is not delivered"}));
    end

    if (checks_failed == failed_before && !job.aborted_check) begin
      exact_jobs++;
      for (int t = 0; t < int'(CL_STEPS); t++)
        exact_decodes[t] += (list_run >= 0) ?
            list_prefix[job.index][list_run*RES_FIELDS+RES_STEP_DECODES0+t] :
            job.result[RES_STEP_DECODES0+t];
      if (job.result[RES_STATUS] == int'(CL_STATUS_DELIVERED))
        exact_payloads[job.result[RES_LAST_STEP]%CL_STEPS]++;
    end

    // Bookkeeping for the block's counters and log
    // A stopped job ran some of the model's decodes, and cl_post counts and logs a
    // miscorrection even when its result arrives after the stop
    if (job.aborted_check) begin
      // A stopped job whose whole run finds an erased page may have logged it first
      if (job.race && job.alt_result[RES_STATUS] == int'(CL_STATUS_ERASED)) log_slack[CL_LOG_ERASED]++;
      expect_decodes_slack += job.result[RES_DECODES] + job.result[RES_DECODES_STOPPED] + 1;
      expect_miscorrections_slack += job.result[RES_MISCORRECTIONS];
      log_slack[CL_LOG_MISCORRECTION] += job.result[RES_MISCORRECTIONS];
      u_mem.drop_rules(longint'(cfg_staging_base) + longint'(cpl.job) * JOB_STAGING_BYTES,
                       longint'(cfg_staging_base) + longint'(cpl.job + 1) * JOB_STAGING_BYTES);
    end else begin
      // Of a failed list read, the members decoded ahead of it are not known
      if (list_error_checked(job)) begin
        expect_decodes += job.result[RES_DECODES] - job.result[RES_STEP_DECODES0+STEP_XOR];
        expect_decodes_slack += job.result[RES_STEP_DECODES0+STEP_XOR];
      end else begin
        expect_decodes += job.result[RES_DECODES];
      end
      expect_decodes_slack += job.result[RES_DECODES_STOPPED];
      expect_miscorrections += job.result[RES_MISCORRECTIONS];
      expect_log[CL_LOG_MISCORRECTION] += job.result[RES_MISCORRECTIONS];
    end
    if (list_error_checked(job) && list_error_fired(job)) begin
      list_log_t entry;
      entry.ctx = int'(cpl.job);
      entry.gen = job.generation;
      entry.member = list_member[job.index];
      entry.who = who;
      list_logs.push_back(entry);
    end
    expect_log[CL_LOG_MEM_UNCORRECTED] += job.result[RES_MEM_UNCORRECTED];
    if (job.mem_choices != 0) begin
      expect_mem_uncorrected_shared += job.result[RES_MEM_UNCORRECTED];
      foreach (expect_mem_uncorrected_slack[m])
      if (job.mem_choices[m]) expect_mem_uncorrected_slack[m] += 2 * job.result[RES_MEM_UNCORRECTED];
    end else if (job.mem_target2 >= 0) begin
      expect_mem_uncorrected[job.mem_target%CL_MEMS] += job.result[RES_MEM_UNCORRECTED] / 2;
      expect_mem_uncorrected[job.mem_target2%CL_MEMS] += job.result[RES_MEM_UNCORRECTED] - job.result[RES_MEM_UNCORRECTED] / 2;
    end else begin
      expect_mem_uncorrected[job.mem_target%CL_MEMS] += job.result[RES_MEM_UNCORRECTED];
    end
    expect_restarts += int'(cpl.restarts);
    case (cpl.status)
      CL_STATUS_TIMEOUT: begin
        expect_timeouts++;
        expect_log[CL_LOG_TIMEOUT]++;
      end
      CL_STATUS_ABORTED: expect_aborts++;
      CL_STATUS_DELIVERED: begin
        expect_corrected_bits += int'(cpl.corrected_bits);
        if (cpl.last_step < CL_STEPS) expect_delivered_step[cpl.last_step]++;
      end
      default: ;
    endcase
    if (job.result[RES_STATUS] == int'(CL_STATUS_ERASED)) expect_log[CL_LOG_ERASED]++;
    if (job.result[RES_STATUS] == int'(CL_STATUS_BAD_DESCRIPTOR))
      expect_log[CL_LOG_BAD_DESCRIPTOR]++;
    // Only a DELIVERED completion writes the entry back. A stopped job of random_stops
    // carries the model's whole run here, which may have delivered.
    if (job.result[RES_HISTORY_WRITE] != 0 && CL_HISTORY_EN && cpl.status == CL_STATUS_DELIVERED)
      history_shadow[job.group_slot] = job.result[RES_HISTORY_ENTRY];

    live_by_tag.delete(int'(job.tag));
    /* verilator unroll_disable */
    foreach (jobs[i]) begin
      if (jobs[i].submitted && !jobs[i].completed && !jobs[i].abandoned && jobs[i].tag == job.tag) begin
        live_by_tag[int'(job.tag)] = i;
        break;
      end
    end
    live_by_addr.delete(addr_key(job.address));
    if (job.aborted_check) stopped_by_addr[addr_key(job.address)] = job.index;
    for (int b = 0; b < CL_PAYLOAD_BEATS; b++) out_owner.delete(longint'(job.out_addr) / 32 + b);
    for (int b = 0; b < CL_CW_BEATS; b++) hard_owner.delete(longint'(job.hard_addr) / 32 + b);
    slot_owner.delete(job.group_slot);
    foreach (job.members[m]) begin
      member_owner.delete(addr_key(job.members[m]));
      member_index.delete(addr_key(job.members[m]));
    end
    for (int b = 0; b < job.members.size(); b++)
      list_owner.delete(longint'(job.list_addr) / 32 + b);
    live_count--;
  endtask

  // Completion ring reader; reader_hold lets the ring fill
  task automatic cpl_reader();
    /* verilator no_inline_task */
    int epoch;
    reader_active = 1'b1;
    epoch = reset_epoch;
    while (reader_run && epoch == reset_epoch) begin
      logic [31:0] tail_word;
      int tail;
      int fill;
      if (reader_hold) begin
        @(posedge clk);
        continue;
      end
      if (reader_delay > 0) repeat (reader_delay) @(posedge clk);
      if (reader_irq) begin
        int waited;
        waited = 0;
        while (!irq && waited < 20000 && reader_run && !reader_hold) begin
          @(posedge clk);
          waited++;
        end
        if (!reader_run || reader_hold) continue;
      end
      reg_read(CL_REG_CPL_TAIL, tail_word);
      if (epoch != reset_epoch || !reader_run) break;
      tail = int'(tail_word[6:0]);
      note_tail(tail);
      fill = (tail - cpl_head) & 127;
      if (fill > max_cpl_fill) max_cpl_fill = fill;
      if (fill > RING_ENTRIES)
        tb_fail($sformatf(
                "completion ring holds %0d entries (head %0d tail %0d)", fill, cpl_head, tail));
      if (fill == 0) begin
        if (reader_irq && irq) begin
          repeat (8) @(posedge clk);
          reg_read(CL_REG_CPL_TAIL, tail_word);
          if (int'(tail_word[6:0]) == cpl_head && irq)
            tb_fail("irq_o high with IRQ_MASK = CPL and an empty completion ring");
        end
        repeat (32) @(posedge clk);
        continue;
      end
      while (cpl_head != tail && reader_run && epoch == reset_epoch) begin
        logic [31:0] words[8];
        int entry;
        entry = cpl_head % RING_ENTRIES;
        /* verilator unroll_disable */
        for (int w = 0; w < 8; w++) reg_read(CL_REG_CPL_RING + 16'(32 * entry + 4 * w), words[w]);
        if (epoch != reset_epoch) break;
        check_completion(words);
        if (abort_completed_pct > 0 && rng.chance(abort_completed_pct)) begin
          tb_note($sformatf("abort of tag 0x%04h, whose completion was just read", words[0][15:0]));
          reg_write(REG_ABORT, {16'd0, words[0][15:0]});
          aborts_after_completion++;
        end
        cpl_head = (cpl_head + 1) & 127;
        reg_write(CL_REG_CPL_HEAD, 32'(cpl_head));
      end
      repeat (8) @(posedge clk);
    end
    reader_active = 1'b0;
  endtask

  task automatic start_reader();
    /* verilator no_inline_task */
    reader_run = 1'b1;
    fork
      cpl_reader();
    join_none
    @(posedge clk);
  endtask

  task automatic stop_reader();
    /* verilator no_inline_task */
    reader_run = 1'b0;
    while (reader_active) @(posedge clk);
  endtask

  // Cycle budgets are about twice a passing run at Z = 256. A run at Z = 512 used 6 to 14%
  // more cycles (loads, staging and data out move twice the beats, the engines take the
  // same cycles per iteration), so the budget grows by a quarter there.
  function automatic longint unsigned scaled_budget(longint unsigned cycles_z256);
    return cycles_z256 * longint'(CL_Z + 768) / 1024;
  endfunction

  // Progress line, flushed at once so a long run shows where it waits
  function automatic void progress(string what);
    $display("cycle %0d: %s", cycle, what);
    $fflush;
  endfunction

  function automatic void report_live();
    /* verilator unroll_disable */
    foreach (jobs[i]) begin
      if (jobs[i].submitted && !jobs[i].completed && !jobs[i].abandoned) begin
        $display("  still live: %s, model %s, senses seen %0d of %0d, context %0d",
                 jobs[i].describe(), status_name(jobs[i].result[RES_STATUS]), jobs[i].senses_seen,
                 jobs[i].result[RES_SENSES], jobs[i].ctx_index);
      end
    end
  endfunction

  // Wait until every launched job has completed
  task automatic wait_done(string what);
    /* verilator no_inline_task */
    while (live_count != 0) repeat (256) @(posedge clk);
    progress($sformatf("%s: all jobs done", what));
  endtask

  // Wait for one job's completion; a completion that does not come within limit cycles ends
  // the run, because every later step of the test would wait behind it
  task automatic await_job(tb_job job, int limit, string what, bit quiet = 1'b0);
    /* verilator no_inline_task */
    longint unsigned deadline;
    deadline = cycle + longint'(limit);
    while (!job.completed && cycle < deadline) repeat (16) @(posedge clk);
    if (job.completed) begin
      if (!quiet)
        progress($sformatf(
                 "%s: %s completed %s", what, job.describe(), status_name(job.result[RES_STATUS])));
      return;
    end
    tb_fail($sformatf("%s: %s not completed within %0d cycles", what, job.describe(), limit));
    report_live();
    finish_run();
  endtask

  // A code 4 entry read from the log, taken by the failed list read it names. A job known by
  // its context and generation must name its own member; one that sensed nothing is known by
  // its context only, where a decode input error of another job can sit too.
  function automatic void claim_list_log(cl_log_t entry);
    foreach (list_logs[i]) begin
      if (int'(entry.job) != list_logs[i].ctx) continue;
      if (list_logs[i].gen >= 0) begin
        if (int'(entry.gen) != list_logs[i].gen) continue;
        void'(tb_check_eq(entry.info[4:0], list_logs[i].member,
                          {list_logs[i].who, ": member of its code 4 entry"}));
        list_logs.delete(i);
        return;
      end
      if (int'(entry.info[4:0]) == list_logs[i].member) begin
        list_logs.delete(i);
        return;
      end
    end
  endfunction

  // Failed data-out bursts since the reset of jobs that ended ABORTED or TIMEOUT. Such a
  // job logs no code 3 entry when the stop came before its result, so these may be missing
  // from the log.
  function automatic int stopped_write_failures();
    int count;
    count = 0;
    for (int i = mem_write_fail_base; i < u_mem.failed_writes.size(); i++) begin
      axi_burst_t burst;
      burst = u_mem.failed_writes[i];
      if (burst.id != int'(CL_WR_CLIENT_POST)) continue;
      foreach (jobs[j]) begin
        if (burst.addr < longint'(jobs[j].out_addr) ||
            burst.addr >= longint'(jobs[j].out_addr) + PAYLOAD_BYTES)
          continue;
        if (jobs[j].completed && jobs[j].result[RES_STATUS] inside {int'(CL_STATUS_ABORTED), int'(CL_STATUS_TIMEOUT)})
          count++;
        break;
      end
    end
    return count;
  endfunction

  // Counters, error log and interrupt once the block is quiet
  task automatic check_counters(bit check_log);
    /* verilator no_inline_task */
    logic [31:0] value;
    int sense_errors;
    int read_fail_bursts;
    int read_fail_beats;
    int write_fail_bursts;
    reg_read(CL_REG_JOBS_DONE, value);
    void'(tb_check_eq(value, completions, "JOBS_DONE"));
    reg_read(CL_REG_MISCORRECTIONS, value);
    void'(tb_check(
        int'(value) >= expect_miscorrections &&
            int'(value) <= expect_miscorrections + expect_miscorrections_slack,
        $sformatf(
            "MISCORRECTIONS %0d, expected %0d to %0d",
            value,
            expect_miscorrections,
            expect_miscorrections + expect_miscorrections_slack)
    ));
    reg_read(CL_REG_DECODES, value);
    if (expect_decodes_slack == 0) void'(tb_check_eq(value, expect_decodes, "DECODES"));
    else
      void'(tb_check(
          int'(value) >= expect_decodes && int'(value) <= expect_decodes + expect_decodes_slack,
          $sformatf(
              "DECODES %0d, expected %0d to %0d",
              value,
              expect_decodes,
              expect_decodes + expect_decodes_slack)
      ));
    check_job_counters();
    sense_errors = (u_sense.failed_sent - sense_failed_base) + (u_sense.length_errors_sent - sense_length_base)
                 + (u_sense.spurious_sent - sense_spurious_base);
    reg_read(CL_REG_SENSE_ERRORS, value);
    void'(tb_check_eq(value, sense_errors, "SENSE_ERRORS"));
    write_fail_bursts = u_mem.failed_writes.size() - mem_write_fail_base;
    read_fail_bursts  = u_mem.failed_read_bursts - mem_read_fail_base;
    read_fail_beats   = u_mem.failed_read_beats - mem_read_beat_fail_base;
    reg_read(CL_REG_AXI_ERRORS, value);
    void'(tb_check(
        int'(value) >= write_fail_bursts + read_fail_bursts &&
                   int'(value) <= write_fail_bursts + read_fail_beats,
        $sformatf(
            "AXI_ERRORS %0d, expected %0d write responses plus %0d to %0d read responses",
            value,
            write_fail_bursts,
            read_fail_bursts,
            read_fail_beats)
    ));
    reg_read(CL_REG_STATUS, value);
    void'(tb_check_eq(value[6:0], 0, "STATUS active jobs when quiet"));
    void'(tb_check_eq(value[16], 1, "STATUS idle when quiet"));
    reg_read(CL_REG_CPL_TAIL, value);
    void'(tb_check_eq(value[6:0], cpl_head, "CPL_TAIL once every completion was read"));
    reg_read(CL_REG_DESC_HEAD, value);
    void'(tb_check_eq(value[6:0], desc_tail, "DESC_HEAD once every descriptor was fetched"));

    if (check_log && log_exact) begin
      drain_log_exact("error log at the end");
    end else if (check_log) begin
      int counts[16];
      int slack[16];
      int total_expected;
      int total_flexible;
      int popped;
      int write_fail_stopped;
      bit [15:0] flexible;
      logic [31:0] count_word;
      write_fail_stopped = stopped_write_failures();
      foreach (slack[i]) slack[i] = log_slack[i];
      expect_log[CL_LOG_SENSE_FAIL] = u_sense.failed_sent - sense_failed_base;
      expect_log[CL_LOG_SENSE_LENGTH] = u_sense.length_errors_sent - sense_length_base;
      expect_log[CL_LOG_SENSE_TAG] = u_sense.spurious_sent - sense_spurious_base;
      expect_log[CL_LOG_AXI_WRITE] = write_fail_bursts - write_fail_stopped;
      slack[CL_LOG_AXI_WRITE] += write_fail_stopped;
      expect_log[CL_LOG_AXI_READ] = read_fail_bursts;
      expect_log[CL_LOG_REG_REFUSED] = refused_writes;
      // Corrected errors are counted, never logged, and stale events of aborted jobs
      // are logged as they come
      expect_log[CL_LOG_MEM_CORRECTED] = 0;
      flexible = '0;
      flexible[CL_LOG_INTERNAL] = log_internal_free;
      total_expected = 0;
      total_flexible = 0;
      foreach (expect_log[i]) begin
        if (flexible[i]) begin
          total_flexible += 64;
        end else begin
          total_expected += expect_log[i];
          total_flexible += slack[i];
        end
      end
      popped = 0;
      foreach (counts[i]) begin
        counts[i] = log_popped[i];
        popped += log_popped[i];
      end
      reg_read(CL_REG_ERRLOG_COUNT, count_word);
      if (total_expected + total_flexible <= int'(CL_ERRLOG_ENTRIES) && total_flexible != 0) begin
        void'(tb_check(
            int'(count_word[6:0]) >= total_expected - popped && int'(count_word[6:0]) <=
                       total_expected + total_flexible - popped,
            $sformatf(
                "ERRLOG_COUNT %0d entries, expected %0d to %0d",
                count_word[6:0],
                total_expected - popped,
                total_expected + total_flexible - popped)
        ));
      end else if (total_expected <= int'(CL_ERRLOG_ENTRIES) && total_flexible == 0) begin
        void'(tb_check_eq(count_word[6:0], total_expected - popped, "ERRLOG_COUNT entries"));
        void'(tb_check_eq(count_word[31], 0, "ERRLOG_COUNT overflow"));
      end else if (total_flexible != 0 || popped != 0) begin
        tb_note("error log may have overflowed; its count is not checked");
      end else begin
        void'(tb_check_eq(count_word[6:0], CL_ERRLOG_ENTRIES, "ERRLOG_COUNT entries when full"));
        void'(tb_check_eq(count_word[31], 1, "ERRLOG_COUNT overflow"));
      end
      /* verilator unroll_disable */
      for (int i = 0; i < int'(count_word[6:0]); i++) begin
        reg_read(CL_REG_ERRLOG_DATA, value);
        if (!tb_check(value[31], $sformatf("ERRLOG_DATA entry %0d not valid", i))) break;
        counts[value[3:0]]++;
        if (value[3:0] == 4'(CL_LOG_AXI_READ)) claim_list_log(value[30:0]);
      end
      reg_read(CL_REG_ERRLOG_DATA, value);
      void'(tb_check_eq(value, 0, "ERRLOG_DATA of an empty log"));
      // Without an overflow every entry logged since the reset was read, here or earlier
      if (total_expected + total_flexible <= int'(CL_ERRLOG_ENTRIES) || !count_word[31]) begin
        /* verilator unroll_disable */
        foreach (counts[i]) begin
          if (!flexible[i])
            void'(tb_check(
                counts[i] >= expect_log[i] && counts[i] <= expect_log[i] + slack[i],
                $sformatf(
                    "error log entries with code %0d: %0d, expected %0d to %0d",
                    i,
                    counts[i],
                    expect_log[i],
                    expect_log[i] + slack[i])
            ));
        end
        if (log_popped[CL_LOG_AXI_READ] == 0)
          foreach (list_logs[i])
          tb_fail($sformatf("%s: no code 4 entry of context %0d names member %0d, whose list record failed",
                            list_logs[i].who, list_logs[i].ctx, list_logs[i].member));
      end
    end
    list_logs.delete();

    // Interrupt follows the enabled status bits
    repeat (8) @(posedge clk);
    begin
      logic [31:0] status;
      logic [31:0] mask;
      reg_read(CL_REG_IRQ_STATUS, status);
      reg_read(CL_REG_IRQ_MASK, mask);
      void'(tb_check_eq(status[CL_IRQ_CPL_BIT], 0, "IRQ_STATUS.CPL with an empty completion ring"));
      repeat (8) @(posedge clk);
      void'(tb_check_eq(irq, |(status[5:0] & mask[5:0]), "irq_o against IRQ_STATUS and IRQ_MASK"));
    end
  endtask

  // Completion and memory counters of the contract's register map
  task automatic check_job_counters();
    /* verilator no_inline_task */
    logic [31:0] value;
    int uncorrected_seen;
    int uncorrected_expected;
    reg_read(REG_TIMEOUTS, value);
    void'(tb_check_eq(value, expect_timeouts, "TIMEOUTS"));
    reg_read(REG_ABORTS, value);
    void'(tb_check_eq(value, expect_aborts, "ABORTS"));
    reg_read(REG_CORRECTED_BITS, value);
    void'(tb_check_eq(value, expect_corrected_bits, "CORRECTED_BITS"));
    reg_read(REG_RESTARTS, value);
    void'(tb_check_eq(value, expect_restarts, "RESTARTS"));
    /* verilator unroll_disable */
    for (int s = 0; s < int'(CL_STEPS); s++) begin
      reg_read(REG_DELIVERED_STEP + 16'(4 * s), value);
      void'(tb_check_eq(value, expect_delivered_step[s], $sformatf("DELIVERED_STEP %0d", s)));
    end
    uncorrected_seen = 0;
    uncorrected_expected = 0;
    /* verilator unroll_disable */
    for (int m = 0; m < int'(CL_MEMS); m++) begin
      // One flipped bit is counted each time its word is read before it is rewritten
      reg_read(REG_MEM_CORRECTED + 16'(4 * m), value);
      void'(tb_check(
          (mem_corrected_loose || int'(value) >= expect_mem_corrected[m]) &&
              int'(value) <= 4 * expect_mem_corrected[m],
          $sformatf(
              "MEM_CORRECTED %0d: %0d, expected %0d to %0d",
              m,
              value,
              expect_mem_corrected[m],
              4 * expect_mem_corrected[m])
      ));
      // A double-bit APP error found by the check sweep may be read twice
      reg_read(REG_MEM_UNCORRECTED + 16'(4 * m), value);
      tb_note($sformatf("MEM_UNCORRECTED %0d: %0d", m, value));
      void'(tb_check(
          int'(value) >= expect_mem_uncorrected[m] &&
              int'(value) <= 2 * expect_mem_uncorrected[m] + expect_mem_uncorrected_slack[m],
          $sformatf(
              "MEM_UNCORRECTED %0d: %0d, expected %0d to %0d",
              m,
              value,
              expect_mem_uncorrected[m],
              2 * expect_mem_uncorrected[m] + expect_mem_uncorrected_slack[m])
      ));
      uncorrected_seen += int'(value);
      uncorrected_expected += expect_mem_uncorrected[m];
    end
    if (expect_mem_uncorrected_shared != 0)
      void'(tb_check(
          uncorrected_seen >= uncorrected_expected + expect_mem_uncorrected_shared,
          $sformatf(
              "MEM_UNCORRECTED over all memories: %0d, expected at least %0d",
              uncorrected_seen,
              uncorrected_expected + expect_mem_uncorrected_shared)
      ));
  endtask

  // Test bodies
  `include "cl_tb_tests.svh"
  `include "cl_tb_tests_cov.svh"
  `include "cl_tb_tests_stress.svh"
  `include "cl_tb_tests_status.svh"
  `include "cl_tb_tests_log.svh"
  `include "cl_tb_tests_abort_port.svh"
  `include "cl_tb_tests_stall.svh"
  `include "cl_tb_tests_xor_abort.svh"

  // Cycle watchdog
  initial begin
    wait (cycle_budget != 0);
    while (cycle < cycle_budget) @(posedge clk);
    tb_fail($sformatf(
            "test %s ran past its budget of %0d cycles (%0d jobs live)",
            test_name,
            cycle_budget,
            live_count
            ));
    report_live();
    finish_run();
  end

  // What the run exercised
  function automatic void print_summary();
    int by_status[8];
    int by_step[8];
    int launched;
    string line;
    foreach (by_status[i]) by_status[i] = 0;
    foreach (by_step[i]) by_step[i] = 0;
    launched = 0;
    foreach (jobs[i]) begin
      if (!jobs[i].submitted) continue;
      launched++;
      by_status[jobs[i].result[RES_STATUS]&7]++;
      by_step[jobs[i].result[RES_LAST_STEP]&7]++;
    end
    line = "";
    foreach (by_status[i])
    if (by_status[i] != 0) line = {line, $sformatf(" %s %0d", status_name(i), by_status[i])};
    $display("summary: %0d jobs launched, %0d completions read, expected%s", launched, completions,
             line);
    $display(
        "summary: last steps HARD %0d RETRY %0d VALLEY %0d SOFT2 %0d SOFT3 %0d none %0d; %0d senses, %0d failed, %0d wrong length, %0d unknown tags (%0d stale copies), %0d withheld",
        by_step[0], by_step[1], by_step[2], by_step[3], by_step[4], by_step[7],
        u_sense.requests_total, u_sense.failed_sent, u_sense.length_errors_sent,
        u_sense.spurious_sent, u_sense.stale_sent, u_sense.withheld);
    $display(
        "summary: %0d jobs with soft senses outstanding at once at most; %0d scratch slot writes; %0d decoder starts; %0d senses of stopped jobs requested after their completion",
        soft_jobs_max, scratch_writes, eng_starts, late_requests);
    $display(
        "bit-exact: %0d completions equal to the model in every field; decodes behind them HARD %0d RETRY %0d VALLEY %0d SOFT2 %0d SOFT3 %0d XOR %0d; delivered payloads HARD %0d RETRY %0d VALLEY %0d SOFT2 %0d SOFT3 %0d XOR %0d",
        exact_jobs, exact_decodes[0], exact_decodes[1], exact_decodes[2], exact_decodes[3],
        exact_decodes[4], exact_decodes[5], exact_payloads[0], exact_payloads[1],
        exact_payloads[2], exact_payloads[3], exact_payloads[4], exact_payloads[5]);
    $display(
        "summary: %0d slots staged, %0d loaded, %0d loaded again; SLVERR on %0d write and %0d read bursts; %0d bursts outstanding at most; ring fill %0d at most",
        staged_slots, loaded_slots, reloaded_slots, u_mem.failed_writes.size(),
        u_mem.failed_read_bursts, u_mem.max_outstanding_seen, max_cpl_fill);
    $display(
        "summary: %0d staging bursts of failed or scratch fills compared as written; %0d fills behind a failed response tied by their data; %0d beats written past the end of failed responses",
        stage_bursts_compared, stage_behind_failed, stage_uncarried);
  endfunction

  function automatic void finish_run();
    print_summary();
    $display("cycles: %0d used of a budget of %0d", cycle, cycle_budget);
    $display("%s seed %0d: %0d passed, %0d failed", test_name, seed, checks_passed, checks_failed);
    // A run listed as a known issue ends without $fatal so that its coverage data is written
    if (checks_failed != 0 || checks_passed == 0) begin
      if ($test$plusargs("known_issue")) $display("test %s failed, listed as a known issue", test_name);
      else $fatal(1, "test %s failed", test_name);
    end
    $finish;
  endfunction

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("jobs=%d", job_scale)) job_scale = 0;
    if (!$value$plusargs("fresh_ber=%f", fresh_ber)) fresh_ber = 0.0004;
    if (!$value$plusargs("retention=%f", aged_retention_mv)) aged_retention_mv = 420.0;
    if ($test$plusargs("verbose")) verbose = 1'b1;
    if ($test$plusargs("fail_fast")) fail_fast = 1'b1;

    // A falling edge on rst_ni after time zero resets the block asynchronously.
    // The synchronizer flops are held high until then, because from a random
    // power-up state their output may start low, and a reset that never falls
    // leaves every flop behind it unreset until the first clock edge. The
    // silicon's level-sensitive reset has no such gap.
    force u_dut.u_rst_sync.sync_q = '1;
    rst_n = 1'b1;
    #0.25;
    release u_dut.u_rst_sync.sync_q;
    #0.25;
    rst_n = 1'b0;
    cycle_budget = 0;
    cycle = 0;
    rng = new(seed);
    eng_starts = 0;
    eng_start_cycles.delete();
    dec_out_columns = 0;
    exact_jobs = 0;
    foreach (exact_payloads[t]) begin
      exact_payloads[t] = 0;
      exact_decodes[t]  = 0;
    end
    u_mem.seed(seed ^ 64'h6D656D);
    u_sense.seed(seed ^ 64'h73656E7365);
    u_axil.seed(seed ^ 64'h61786C);
    next_tag = int'(rng.range(0, 255)) << 8;
    next_buffer_addr = 64'h4000_0000;
    foreach (group_next[g]) group_next[g] = 0;
    reset_epoch = 0;
    shadow_reset();
    if (cl_tb_model_z() != int'(CL_Z))
      $fatal(1, "C model built for Z = %0d, RTL for Z = %0d", cl_tb_model_z(), CL_Z);
    if (cl_tb_result_fields() != RES_FIELDS) $fatal(1, "DPI result layout mismatch");
    if (cl_tb_nand_setup(longint'(seed), fresh_ber) != 0) $fatal(1, "NAND model setup failed");
    $display("test %s seed %0d Z %0d", test_name, seed, CL_Z);

    run_test(test_name);
    finish_run();
  end

endmodule
