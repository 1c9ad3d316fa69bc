// Decoder engines
`include "cl_assert.svh"

module cl_ldpc
  import cl_code_pkg::*;
  import cl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input cl_cfg_t cfg_i,
    input logic [CL_ENGINES-1:0] eng_start_valid_i,
    output logic [CL_ENGINES-1:0] eng_start_ready_o,
    input cl_eng_start_t [CL_ENGINES-1:0] eng_start_i,
    output logic [CL_ENGINES-1:0] eng_llr_rd_en_o,
    output logic [CL_ENGINES-1:0] eng_llr_rd_bank_o,
    output cl_column_t [CL_ENGINES-1:0] eng_llr_rd_column_o,
    input logic [CL_ENGINES-1:0][CL_Z*CL_LLR_BITS-1:0] eng_llr_rd_data_i,
    input logic [CL_ENGINES-1:0] eng_llr_rd_uncorrected_i,
    output cl_ldpc_pkg::cl_emem_req_t [CL_ENGINES-1:0] emem_req_o,
    input cl_ldpc_pkg::cl_emem_rsp_t [CL_ENGINES-1:0] emem_rsp_i,
    output logic [CL_ENGINES-1:0] out_valid_o,
    input logic [CL_ENGINES-1:0] out_ready_i,
    output cl_dec_head_t [CL_ENGINES-1:0] out_head_o,
    output cl_dec_beat_t [CL_ENGINES-1:0] out_beat_o,
    output logic [CL_ENGINES-1:0] decode_done_o,
    output logic [CL_ENGINES-1:0] stall_o
);

  // Only the iteration limit is used here, the rest ends in a net sink
  wire unused_cfg;
  assign unused_cfg = ^{cfg_i.enable, cfg_i.staging_base, cfg_i.erased_threshold,
                        cfg_i.retry_limit, cfg_i.retry_length, cfg_i.soft_step, cfg_i.sweep_step,
                        cfg_i.restart_limit, cfg_i.watchdog};

  for (genvar e = 0; e < CL_ENGINES; e++) begin : gen_engine
    cl_ldpc_engine #(
        .ENGINE(1'(e))
    ) u_engine (
        .clk_i               (clk_i),
        .rst_ni              (rst_ni),
        .iter_limit_i        (cfg_i.iter_limit),
        .eng_start_valid_i   (eng_start_valid_i[e]),
        .eng_start_ready_o   (eng_start_ready_o[e]),
        .eng_start_i         (eng_start_i[e]),
        .llr_rd_en_o         (eng_llr_rd_en_o[e]),
        .llr_rd_bank_o       (eng_llr_rd_bank_o[e]),
        .llr_rd_column_o     (eng_llr_rd_column_o[e]),
        .llr_rd_data_i       (eng_llr_rd_data_i[e]),
        .llr_rd_uncorrected_i(eng_llr_rd_uncorrected_i[e]),
        .emem_req_o          (emem_req_o[e]),
        .emem_rsp_i          (emem_rsp_i[e]),
        .out_valid_o         (out_valid_o[e]),
        .out_ready_i         (out_ready_i[e]),
        .out_head_o          (out_head_o[e]),
        .out_beat_o          (out_beat_o[e]),
        .decode_done_o       (decode_done_o[e]),
        .stall_o             (stall_o[e])
    );
  end

  `CL_ASSERT_INIT(cl_ldpc_two_engines, CL_ENGINES == 2)
  for (genvar e = 0; e < CL_ENGINES; e++) begin : gen_check
    localparam logic EngineBit = 1'(e);
    `CL_ASSERT_STABLE(cl_ldpc_start_stable, eng_start_valid_i[e], eng_start_ready_o[e],
                      eng_start_i[e])
    `CL_ASSERT_STABLE(cl_ldpc_out_stable, out_valid_o[e], out_ready_i[e], out_beat_o[e])
    `CL_ASSERT(cl_ldpc_out_bank, out_valid_o[e] |-> (out_head_o[e].bank[1] == EngineBit))
  end

endmodule
