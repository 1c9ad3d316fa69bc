// Retry and LLR tables, and software access to the history table
//
// Both tables sit in RAMs with a valid bit per word in flops, so reset only
// clears the valid bits: an invalid retry word reads zero and an invalid LLR
// word reads its mode's default. Lookups from cl_sense and cl_soft own the
// read port, and a software read waits for the first cycle without a lookup.
// History accesses are passed on to cl_sense, which holds that table.
`include "cl_assert.svh"

module cl_regs_tables
  import cl_pkg::*;
  import cl_reg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic           access_valid_i,
    input  cl_reg_access_t access_i,
    output logic           access_done_o,
    output cl_reg_data_t   access_rdata_o,
    output logic           llr_refused_o,

    input  logic                                    retry_rd_en_i,
    input  cl_page_type_e                           retry_rd_page_type_i,
    input  logic          [CL_RETRY_INDEX_BITS-1:0] retry_rd_entry_i,
    output cl_offsets_t                             retry_rd_offsets_o,

    input  logic                llr_rd_en_i,
    input  cl_die_t             llr_rd_die_i,
    input  cl_page_type_e       llr_rd_page_type_i,
    input  cl_llr_mode_e        llr_rd_mode_i,
    output cl_llr_t       [7:0] llr_rd_table_o,

    output logic                                    hist_req_valid_o,
    input  logic                                    hist_req_ready_i,
    output logic                                    hist_req_write_o,
    output logic          [      CL_GROUP_BITS-1:0] hist_req_group_o,
    output cl_page_type_e                           hist_req_page_type_o,
    output logic          [CL_RETRY_INDEX_BITS-1:0] hist_req_entry_o,
    input  logic                                    hist_rsp_valid_i,
    input  logic          [CL_RETRY_INDEX_BITS-1:0] hist_rsp_entry_i
);

  localparam int unsigned RetrySlots = CL_PAGE_TYPES * CL_RETRY_ENTRIES;
  localparam int unsigned RetrySlotBits = 2 + CL_RETRY_INDEX_BITS;
  localparam int unsigned LlrIndexBits = $clog2(CL_LLR_WORDS);
  localparam int unsigned WindowIndexBits = 11;
  localparam int unsigned RetryEntryLsb = $clog2(CL_REG_RETRY_ENTRY_BYTES);

  typedef logic [RetrySlotBits-1:0] retry_slot_t;
  typedef logic [LlrIndexBits-1:0] llr_index_t;
  typedef logic [WindowIndexBits-1:0] window_index_t;
  typedef cl_llr_t [CL_SOFT_INDICES-1:0] llr_row_t;

  // Access decode
  logic                                    sel_retry;
  logic                                    sel_llr;
  logic                                    sel_history;
  logic                                    access_write;
  logic                                    access_read;
  window_index_t                           window_index;
  window_index_t                           window_third;

  // Retry table
  retry_slot_t                             retry_lookup_slot;
  logic                                    retry_lookup_in_range;
  retry_slot_t                             retry_sw_slot;
  logic                                    retry_sw_word;
  logic                                    retry_read_wait_q;
  logic                                    retry_sw_read;
  logic                                    retry_sw_capture_q;
  logic                                    retry_sw_word_q;
  logic                                    retry_sw_hit_q;
  logic                                    retry_write_done_q;
  retry_slot_t                             retry_raddr;
  logic                                    retry_re;
  logic          [CL_RETRY_WORD0_BITS-1:0] retry_word0_rdata;
  logic          [CL_RETRY_WORD1_BITS-1:0] retry_word1_rdata;
  logic                                    retry_word0_we;
  logic                                    retry_word1_we;
  logic          [         RetrySlots-1:0] retry_word0_valid_q;
  logic          [         RetrySlots-1:0] retry_word1_valid_q;
  logic                                    retry_lookup_hit0_q;
  logic                                    retry_lookup_hit1_q;
  logic                                    retry_staged_q;
  retry_slot_t                             retry_staged_slot_q;
  logic          [CL_RETRY_WORD0_BITS-1:0] retry_staged_data_q;
  logic                                    retry_commit;

  // LLR table
  llr_index_t                              llr_lookup_index;
  logic                                    llr_lookup_in_range;
  llr_index_t                              llr_sw_index;
  cl_llr_mode_e                            llr_sw_mode;
  logic                                    llr_read_wait_q;
  logic                                    llr_sw_read;
  logic                                    llr_sw_capture_q;
  logic                                    llr_sw_hit_q;
  cl_llr_mode_e                            llr_sw_mode_q;
  logic                                    llr_write_done_q;
  llr_index_t                              llr_raddr;
  cl_reg_data_t                            llr_rdata;
  logic                                    llr_we;
  logic                                    llr_word_ok;
  logic          [       CL_LLR_WORDS-1:0] llr_valid_q;
  logic                                    llr_lookup_hit_q;
  cl_llr_mode_e                            llr_lookup_mode_q;

  // History
  logic                                    hist_valid_q;
  logic                                    hist_write_q;
  logic          [      CL_GROUP_BITS-1:0] hist_group_q;
  cl_page_type_e                           hist_page_type_q;
  logic          [CL_RETRY_INDEX_BITS-1:0] hist_entry_q;
  logic                                    hist_wait_q;
  logic                                    hist_take;
  logic                                    hist_answer;
  logic                                    hist_done_q;
  logic          [CL_RETRY_INDEX_BITS-1:0] hist_rdata_q;
  logic          [                    1:0] hist_sw_page_type;

  assign sel_retry = (access_i.addr[15:12] == CL_REG_RETRY_TABLE[15:12]);
  assign sel_llr = (access_i.addr[15:12] == CL_REG_LLR_TABLE[15:12]);
  assign sel_history = (access_i.addr[15:12] == CL_REG_HISTORY[15:12]);
  assign access_write = access_valid_i && access_i.write && access_i.full_word;
  assign access_read = access_valid_i && !access_i.write;

  // Word index inside the LLR and history windows, split by three
  assign window_index = {1'b0, access_i.addr[11:2]};
  assign window_third = cl_third(window_index);

  // Retry table

  assign retry_lookup_slot = {retry_rd_page_type_i, retry_rd_entry_i};
  assign retry_lookup_in_range = (2'(retry_rd_page_type_i) != 2'd3);
  assign retry_sw_slot = access_i.addr[RetryEntryLsb+:RetrySlotBits];
  assign retry_sw_word = access_i.addr[2];

  assign retry_sw_read = ((access_read && sel_retry) || retry_read_wait_q) && !retry_rd_en_i;
  assign retry_raddr = retry_rd_en_i ? retry_lookup_slot : retry_sw_slot;
  assign retry_re = retry_rd_en_i || retry_sw_read;

  // Word 0 is held until word 1 of the same entry is written
  assign retry_word1_we = access_write && sel_retry && retry_sw_word;
  assign retry_commit = retry_word1_we && retry_staged_q && (retry_staged_slot_q == retry_sw_slot);
  assign retry_word0_we = retry_commit;

  cl_ram_1r1w #(
      .DEPTH(RetrySlots),
      .WIDTH(CL_RETRY_WORD0_BITS)
  ) u_retry_word0 (
      .clk_i  (clk_i),
      .re_i   (retry_re),
      .raddr_i(retry_raddr),
      .rdata_o(retry_word0_rdata),
      .we_i   (retry_word0_we),
      .waddr_i(retry_sw_slot),
      .wdata_i(retry_staged_data_q)
  );

  cl_ram_1r1w #(
      .DEPTH(RetrySlots),
      .WIDTH(CL_RETRY_WORD1_BITS)
  ) u_retry_word1 (
      .clk_i  (clk_i),
      .re_i   (retry_re),
      .raddr_i(retry_raddr),
      .rdata_o(retry_word1_rdata),
      .we_i   (retry_word1_we),
      .waddr_i(retry_sw_slot),
      .wdata_i(access_i.wdata[CL_RETRY_WORD1_BITS-1:0])
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retry_word0_valid_q <= '0;
      retry_word1_valid_q <= '0;
      retry_staged_q <= 1'b0;
      retry_read_wait_q <= 1'b0;
      retry_sw_capture_q <= 1'b0;
      retry_write_done_q <= 1'b0;
      retry_lookup_hit0_q <= 1'b0;
      retry_lookup_hit1_q <= 1'b0;
    end else begin
      if (retry_word0_we) retry_word0_valid_q[retry_sw_slot] <= 1'b1;
      if (retry_word1_we) retry_word1_valid_q[retry_sw_slot] <= 1'b1;

      if (access_write && sel_retry && !retry_sw_word) begin
        retry_staged_q <= 1'b1;
      end else if (retry_commit) begin
        retry_staged_q <= 1'b0;
      end

      retry_read_wait_q  <= ((access_read && sel_retry) || retry_read_wait_q) && retry_rd_en_i;
      retry_sw_capture_q <= retry_sw_read;
      retry_write_done_q <= access_write && sel_retry;

      if (retry_rd_en_i) begin
        retry_lookup_hit0_q <= retry_lookup_in_range && retry_word0_valid_q[retry_lookup_slot];
        retry_lookup_hit1_q <= retry_lookup_in_range && retry_word1_valid_q[retry_lookup_slot];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (access_write && sel_retry && !retry_sw_word) begin
      retry_staged_slot_q <= retry_sw_slot;
      retry_staged_data_q <= access_i.wdata;
    end
    if (retry_sw_read) begin
      retry_sw_word_q <= retry_sw_word;
      retry_sw_hit_q <= retry_sw_word ? retry_word1_valid_q[retry_sw_slot]
                                      : retry_word0_valid_q[retry_sw_slot];
    end
  end

  assign retry_rd_offsets_o = cl_offsets_t'({
    retry_lookup_hit1_q ? retry_word1_rdata : '0, retry_lookup_hit0_q ? retry_word0_rdata : '0
  });

  // LLR table

  assign llr_lookup_index = (llr_index_t'(llr_rd_die_i) << 3) + llr_index_t'(llr_rd_die_i)
                            + (llr_index_t'(llr_rd_page_type_i) << 1)
                            + llr_index_t'(llr_rd_page_type_i) + llr_index_t'(llr_rd_mode_i);
  assign llr_lookup_in_range = (2'(llr_rd_page_type_i) != 2'd3) && (2'(llr_rd_mode_i) != 2'd3);
  assign llr_sw_index = access_i.addr[2+:LlrIndexBits];
  assign llr_sw_mode = cl_llr_mode_e'(2'(window_index - 3 * window_third));

  assign llr_sw_read = ((access_read && sel_llr) || llr_read_wait_q) && !llr_rd_en_i;
  assign llr_raddr = llr_rd_en_i ? llr_lookup_index : llr_sw_index;

  // A nibble of -8 has no positive counterpart and is refused
  always_comb begin
    llr_word_ok = 1'b1;
    for (int unsigned i = 0; i < CL_SOFT_INDICES; i++) begin
      if (access_i.wdata[i*CL_LLR_BITS+:CL_LLR_BITS] == CL_LLR_REFUSED) llr_word_ok = 1'b0;
    end
  end

  assign llr_we = access_write && sel_llr && llr_word_ok;
  assign llr_refused_o = access_write && sel_llr && !llr_word_ok;

  cl_ram_1r1w #(
      .DEPTH(CL_LLR_WORDS),
      .WIDTH(CL_REG_DATA_BITS)
  ) u_llr (
      .clk_i  (clk_i),
      .re_i   (llr_rd_en_i || llr_sw_read),
      .raddr_i(llr_raddr),
      .rdata_o(llr_rdata),
      .we_i   (llr_we),
      .waddr_i(llr_sw_index),
      .wdata_i(access_i.wdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      llr_valid_q <= '0;
      llr_read_wait_q <= 1'b0;
      llr_sw_capture_q <= 1'b0;
      llr_write_done_q <= 1'b0;
      llr_lookup_hit_q <= 1'b0;
      llr_lookup_mode_q <= CL_MODE_HARD;
    end else begin
      if (llr_we) llr_valid_q[llr_sw_index] <= 1'b1;
      llr_read_wait_q  <= ((access_read && sel_llr) || llr_read_wait_q) && llr_rd_en_i;
      llr_sw_capture_q <= llr_sw_read;
      llr_write_done_q <= access_write && sel_llr;
      if (llr_rd_en_i) begin
        llr_lookup_hit_q  <= llr_lookup_in_range && llr_valid_q[llr_lookup_index];
        llr_lookup_mode_q <= llr_rd_mode_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (llr_sw_read) begin
      llr_sw_hit_q  <= llr_valid_q[llr_sw_index];
      llr_sw_mode_q <= llr_sw_mode;
    end
  end

  assign llr_rd_table_o = llr_row_t'(llr_lookup_hit_q ? llr_rdata : cl_llr_default(
      llr_lookup_mode_q
  ));

  // History, forwarded to cl_sense

  assign hist_sw_page_type = 2'(window_index - 3 * window_third);
  assign hist_take = hist_valid_q && hist_req_ready_i;
  assign hist_answer = hist_rsp_valid_i && (hist_wait_q || (hist_take && !hist_write_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hist_valid_q <= 1'b0;
      hist_wait_q  <= 1'b0;
      hist_done_q  <= 1'b0;
      hist_rdata_q <= '0;
    end else begin
      if (access_valid_i && sel_history && CL_HISTORY_EN) begin
        hist_valid_q <= 1'b1;
      end else if (hist_take) begin
        hist_valid_q <= 1'b0;
      end

      if (hist_take && !hist_write_q && !hist_rsp_valid_i) begin
        hist_wait_q <= 1'b1;
      end else if (hist_answer) begin
        hist_wait_q <= 1'b0;
      end

      hist_done_q <= (access_valid_i && sel_history && !CL_HISTORY_EN)
                     || (hist_take && hist_write_q) || hist_answer;
      if (hist_answer) begin
        hist_rdata_q <= hist_rsp_entry_i;
      end else if (access_valid_i) begin
        hist_rdata_q <= '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (access_valid_i && sel_history) begin
      hist_write_q <= access_i.write;
      hist_group_q <= window_third[CL_GROUP_BITS-1:0];
      hist_page_type_q <= cl_page_type_e'(hist_sw_page_type);
      hist_entry_q <= access_i.write ? access_i.wdata[CL_RETRY_INDEX_BITS-1:0] : '0;
    end
  end

  assign hist_req_valid_o = hist_valid_q;
  assign hist_req_write_o = hist_write_q;
  assign hist_req_group_o = hist_group_q;
  assign hist_req_page_type_o = hist_page_type_q;
  assign hist_req_entry_o = hist_entry_q;

  // Access response

  assign access_done_o = retry_sw_capture_q || retry_write_done_q || llr_sw_capture_q
                         || llr_write_done_q || hist_done_q;

  always_comb begin
    access_rdata_o = '0;
    if (retry_sw_capture_q && retry_sw_hit_q) begin
      access_rdata_o = retry_sw_word_q ? CL_REG_DATA_BITS'(retry_word1_rdata) : retry_word0_rdata;
    end
    if (llr_sw_capture_q) begin
      access_rdata_o = llr_sw_hit_q ? llr_rdata : cl_llr_default(llr_sw_mode_q);
    end
    if (hist_done_q) begin
      access_rdata_o = CL_REG_DATA_BITS'(hist_rdata_q);
    end
  end

  `CL_ASSERT(cl_regs_tables_one_done, $onehot0({retry_sw_capture_q, retry_write_done_q,
                                                llr_sw_capture_q, llr_write_done_q, hist_done_q}))
  `CL_ASSERT(cl_regs_tables_retry_type, retry_rd_en_i |-> retry_lookup_in_range)
  `CL_ASSERT(cl_regs_tables_llr_select, llr_rd_en_i |-> llr_lookup_in_range)
  `CL_ASSERT(cl_regs_tables_retry_window,
             (access_valid_i && sel_retry) |-> (access_i.addr[9:8] != 2'd3))
  `CL_ASSERT(cl_regs_tables_llr_window,
             (access_valid_i && sel_llr) |-> (window_index < WindowIndexBits'(CL_LLR_WORDS)))
  `CL_ASSERT(
      cl_regs_tables_history_window,
      (access_valid_i && sel_history) |-> (window_index < WindowIndexBits'(CL_HISTORY_WORDS)))
  `CL_ASSERT_STABLE(cl_regs_tables_hist_stable, hist_req_valid_o, hist_req_ready_i, {
                    hist_req_write_o, hist_req_group_o, hist_req_page_type_o, hist_req_entry_o})
  `CL_ASSERT(cl_regs_tables_hist_rsp_expected,
             hist_rsp_valid_i |-> (hist_wait_q || (hist_take && !hist_write_q)))
  `CL_ASSERT(
      cl_regs_tables_access_idle,
      access_valid_i |-> !(hist_valid_q || hist_wait_q || retry_read_wait_q || llr_read_wait_q))

endmodule
