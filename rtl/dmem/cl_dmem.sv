// Decoder memories and decode dispatch
//
// Every engine owns two LLR banks, so one codeword loads while the other
// decodes, and one set of private memories. The dispatcher assigns each decode
// request to a free bank, has the loader fill it and hands it to the engine,
// and the bank stays with that engine until cl_post releases it. An abort
// withdraws the job's queued requests and banks in the dispatcher, which then
// has the engines stop the job, and a bank an engine stopped comes back here.
`include "cl_assert.svh"

module cl_dmem
  import cl_code_pkg::*;
  import cl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input cl_cfg_t cfg_i,
    input logic dec_req_valid_i,
    output logic dec_req_ready_o,
    input cl_dec_req_t dec_req_i,
    output logic dmem_evt_valid_o,
    input logic dmem_evt_ready_i,
    output cl_dmem_evt_t dmem_evt_o,
    output logic load_valid_o,
    input logic load_ready_i,
    output cl_load_cmd_t load_o,
    input logic bank_wr_valid_i,
    input cl_bank_write_t bank_wr_i,
    input logic load_done_valid_i,
    output logic load_done_ready_o,
    input cl_load_done_t load_done_i,
    output logic [CL_ENGINES-1:0] eng_start_valid_o,
    input logic [CL_ENGINES-1:0] eng_start_ready_i,
    output cl_eng_start_t [CL_ENGINES-1:0] eng_start_o,
    input logic [CL_ENGINES-1:0] eng_llr_rd_en_i,
    input logic [CL_ENGINES-1:0] eng_llr_rd_bank_i,
    input cl_column_t [CL_ENGINES-1:0] eng_llr_rd_column_i,
    output logic [CL_ENGINES-1:0][CL_Z*CL_LLR_BITS-1:0] eng_llr_rd_data_o,
    output logic [CL_ENGINES-1:0] eng_llr_rd_uncorrected_o,
    input cl_ldpc_pkg::cl_emem_req_t [CL_ENGINES-1:0] emem_req_i,
    output cl_ldpc_pkg::cl_emem_rsp_t [CL_ENGINES-1:0] emem_rsp_o,
    input logic bank_release_valid_i,
    input cl_bank_t bank_release_i,
    output logic log_valid_o,
    input logic log_ready_i,
    output cl_log_t log_o,
    input cl_inject_t inject_i,
    output logic inject_done_o,
    output logic inject_missed_o,
    output cl_mem_events_t mem_corrected_o,
    output cl_mem_events_t mem_uncorrected_o,
    input cl_abort_t abort_i,
    output logic abort_ack_o
);

  localparam int unsigned Banks = CL_ENGINES * CL_BANKS_PER_ENGINE;

  logic       [     Banks-1:0] bank_loading;
  logic       [     Banks-1:0] bank_decoding;
  logic       [CL_ENGINES-1:0] eng_abort_valid;
  cl_jobref_t                  eng_abort_owner;
  logic       [CL_ENGINES-1:0] eng_abort_ack;

  // Bank releases from cl_post and from engine aborts
  logic       [CL_ENGINES-1:0] abort_release_q;
  logic       [CL_ENGINES-1:0] abort_bank_q;
  logic       [CL_ENGINES-1:0] abort_stopped;
  logic                        abort_pick;
  logic                        release_valid;
  cl_bank_t                    release_bank;

  // A stopped codeword's bank is held until a cycle without a release from
  // cl_post, which sends at most one per codeword
  always_comb begin
    for (int unsigned e = 0; e < CL_ENGINES; e++) begin
      abort_stopped[e] = emem_req_i[e].abort_ack.ack && emem_req_i[e].abort_ack.stopped;
    end
  end

  assign abort_pick = !abort_release_q[0];
  assign release_valid = bank_release_valid_i || (|abort_release_q);
  assign release_bank = bank_release_valid_i ? bank_release_i
                                             : {abort_pick, abort_bank_q[abort_pick]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_release_q <= '0;
      abort_bank_q <= '0;
    end else begin
      for (int unsigned e = 0; e < CL_ENGINES; e++) begin
        if (abort_stopped[e]) begin
          abort_release_q[e] <= 1'b1;
          abort_bank_q[e] <= emem_req_i[e].abort_ack.bank;
        end else if (!bank_release_valid_i && (abort_pick == e[0])) begin
          abort_release_q[e] <= 1'b0;
        end
      end
    end
  end

  // Dispatch
  cl_dmem_dispatch u_dispatch (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .cfg_i               (cfg_i),
      .dec_req_valid_i     (dec_req_valid_i),
      .dec_req_ready_o     (dec_req_ready_o),
      .dec_req_i           (dec_req_i),
      .dmem_evt_valid_o    (dmem_evt_valid_o),
      .dmem_evt_ready_i    (dmem_evt_ready_i),
      .dmem_evt_o          (dmem_evt_o),
      .load_valid_o        (load_valid_o),
      .load_ready_i        (load_ready_i),
      .load_o              (load_o),
      .load_done_valid_i   (load_done_valid_i),
      .load_done_ready_o   (load_done_ready_o),
      .load_done_i         (load_done_i),
      .eng_start_valid_o   (eng_start_valid_o),
      .eng_start_ready_i   (eng_start_ready_i),
      .eng_start_o         (eng_start_o),
      .bank_release_valid_i(release_valid),
      .bank_release_i      (release_bank),
      .log_valid_o         (log_valid_o),
      .log_ready_i         (log_ready_i),
      .log_o               (log_o),
      .bank_loading_o      (bank_loading),
      .bank_decoding_o     (bank_decoding),
      .inject_i            (inject_i),
      .abort_i             (abort_i),
      .abort_ack_o         (abort_ack_o),
      .eng_abort_valid_o   (eng_abort_valid),
      .eng_abort_owner_o   (eng_abort_owner),
      .eng_abort_ack_i     (eng_abort_ack)
  );

  always_comb begin
    for (int unsigned e = 0; e < CL_ENGINES; e++) begin
      eng_abort_ack[e] = emem_req_i[e].abort_ack.ack;
    end
  end

  // Per-engine banks and private memories
  logic [CL_ENGINES-1:0]              bank_inject_done;
  logic [CL_ENGINES-1:0]              bank_corrected;
  logic [CL_ENGINES-1:0]              bank_uncorrected;
  logic [CL_ENGINES-1:0]              emem_inject_done;
  logic [CL_ENGINES-1:0]              emem_inject_missed;
  logic [CL_ENGINES-1:0][CL_MEMS-1:0] emem_corrected;
  logic [CL_ENGINES-1:0][CL_MEMS-1:0] emem_uncorrected;

  for (genvar e = 0; e < CL_ENGINES; e++) begin : g_engine
    cl_dmem_bank #(
        .ENGINE(1'(e))
    ) u_bank (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .wr_valid_i      (bank_wr_valid_i && (bank_wr_i.bank[CL_BANK_BITS-1:1] == e)),
        .wr_bank_i       (bank_wr_i.bank[0]),
        .wr_column_i     (bank_wr_i.column),
        .wr_llr_i        (bank_wr_i.llr),
        .rd_en_i         (eng_llr_rd_en_i[e]),
        .rd_bank_i       (eng_llr_rd_bank_i[e]),
        .rd_column_i     (eng_llr_rd_column_i[e]),
        .rd_data_o       (eng_llr_rd_data_o[e]),
        .rd_uncorrected_o(eng_llr_rd_uncorrected_o[e]),
        .inject_i        (inject_i),
        .inject_done_o   (bank_inject_done[e]),
        .corrected_o     (bank_corrected[e]),
        .uncorrected_o   (bank_uncorrected[e])
    );

    cl_ldpc_pkg::cl_emem_rsp_t emem_rsp;

    cl_dmem_emem #(
        .ENGINE(1'(e))
    ) u_emem (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .req_i          (emem_req_i[e]),
        .rsp_o          (emem_rsp),
        .take_i         (eng_start_valid_o[e] && eng_start_ready_i[e]),
        .take_bank_i    (eng_start_o[e].bank),
        .release_i      (release_valid && (release_bank[CL_BANK_BITS-1:1] == e)),
        .release_bank_i (release_bank[0]),
        .inject_i       (inject_i),
        .inject_done_o  (emem_inject_done[e]),
        .inject_missed_o(emem_inject_missed[e]),
        .corrected_o    (emem_corrected[e]),
        .uncorrected_o  (emem_uncorrected[e])
    );

    // The engine abort comes from the dispatcher, not the memories
    always_comb begin
      emem_rsp_o[e] = emem_rsp;
      emem_rsp_o[e].abort_req = '{valid: eng_abort_valid[e], owner: eng_abort_owner};
    end

    `CL_ASSERT(
        cl_dmem_read_own_decoding,
        eng_llr_rd_en_i[e] |-> bank_decoding[e*CL_BANKS_PER_ENGINE+int'(eng_llr_rd_bank_i[e])])
  end

  // Memory error events and injection
  always_comb begin
    mem_corrected_o   = '0;
    mem_uncorrected_o = '0;
    for (int unsigned e = 0; e < CL_ENGINES; e++) begin
      for (int unsigned m = 0; m < CL_MEMS; m++) begin
        mem_corrected_o[m][e]   = emem_corrected[e][m];
        mem_uncorrected_o[m][e] = emem_uncorrected[e][m];
      end
      mem_corrected_o[CL_MEM_LLR][e]   = bank_corrected[e];
      mem_uncorrected_o[CL_MEM_LLR][e] = bank_uncorrected[e];
    end
  end

  assign inject_done_o   = (|bank_inject_done) || (|emem_inject_done);
  assign inject_missed_o = |emem_inject_missed;

  `CL_ASSERT(cl_dmem_one_injection, $onehot0(
                                        {bank_inject_done, emem_inject_done, emem_inject_missed}))
  `CL_ASSERT(cl_dmem_missed_armed, inject_missed_o |-> $past(inject_i.armed))
  `CL_ASSERT(cl_dmem_bank_inject_armed, (|bank_inject_done) |-> inject_i.armed)
  `CL_ASSERT(cl_dmem_emem_inject_armed, (|emem_inject_done) |-> $past(inject_i.armed))
  `CL_ASSERT(cl_dmem_write_loading, bank_wr_valid_i |-> bank_loading[bank_wr_i.bank])
  for (genvar e = 0; e < CL_ENGINES; e++) begin : g_abort_check
    `CL_ASSERT(cl_dmem_abort_release_single, abort_stopped[e] |-> !abort_release_q[e])
  end
  `CL_ASSERT_KNOWN(cl_dmem_controls_known, {dec_req_valid_i, load_ready_i, bank_wr_valid_i,
                                            load_done_valid_i, eng_start_ready_i, eng_llr_rd_en_i,
                                            bank_release_valid_i, dmem_evt_ready_i, log_ready_i})
  `CL_ASSERT_STABLE(cl_dmem_dec_req_stable, dec_req_valid_i, dec_req_ready_o, dec_req_i)
  `CL_ASSERT_STABLE(cl_dmem_load_done_stable, load_done_valid_i, load_done_ready_o, load_done_i)
  `CL_ASSERT_STABLE(cl_dmem_evt_stable, dmem_evt_valid_o, dmem_evt_ready_i, dmem_evt_o)
  `CL_ASSERT_STABLE(cl_dmem_log_stable, log_valid_o, log_ready_i, log_o)

endmodule
