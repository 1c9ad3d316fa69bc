// One layered normalized min-sum decoder engine
//
// The engine reads one circulant per cycle from the APP memory, rotates it
// into the row order of the current layer and runs it through one check-node
// lane per row, while the previous layer's results are written back. The
// control, the shifter, the lane groups and the hand-over unit are wired here.
`include "cl_assert.svh"

module cl_ldpc_engine
  import cl_code_pkg::*;
  import cl_pkg::*;
  import cl_ldpc_pkg::*;
#(
    parameter logic ENGINE = 1'b0
) (
    input logic     clk_i,
    input logic     rst_ni,
    input cl_iter_t iter_limit_i,

    input  logic          eng_start_valid_i,
    output logic          eng_start_ready_o,
    input  cl_eng_start_t eng_start_i,

    output logic                              llr_rd_en_o,
    output logic                              llr_rd_bank_o,
    output cl_column_t                        llr_rd_column_o,
    input  logic       [CL_Z*CL_LLR_BITS-1:0] llr_rd_data_i,
    input  logic                              llr_rd_uncorrected_i,

    output cl_emem_req_t emem_req_o,
    input  cl_emem_rsp_t emem_rsp_i,

    output logic         out_valid_o,
    input  logic         out_ready_i,
    output cl_dec_head_t out_head_o,
    output cl_dec_beat_t out_beat_o,
    output logic         decode_done_o,
    output logic         stall_o
);

  localparam int unsigned Groups = CL_LANE_GROUPS;
  localparam int unsigned GroupLanes = CL_LANE_GROUP;

  // Hand-over unit to control
  logic                            decode_start;
  cl_iter_t                        decode_limit;
  logic                            decode_done;
  cl_iter_t                        decode_iterations;
  logic                            decode_converged;
  logic                            decode_mem_error;
  cl_mem_e                         decode_mem;
  logic                            decode_abort;
  logic                            decode_idle;
  logic                            pass_read;
  cl_column_t                      pass_read_column;
  logic                            init_read;
  logic                            init_write;
  cl_column_t                      init_write_column;

  // Control to datapath
  logic                            shift_valid;
  cl_shift_t                       shift_amount;
  cl_ldpc_p1_ctl_t                 p1_ctl;
  cl_ldpc_p2_ctl_t                 p2_ctl;
  cl_ldpc_stage_ctl_t              stage_ctl;
  cl_ldpc_store_ctl_t              store_ctl;
  logic               [Groups-1:0] parity_fail;
  logic               [Groups-1:0] change;
  logic                            app_read;
  cl_app_addr_t                    app_read_column;
  logic                            q_pop;
  cl_q_addr_t                      q_head;

  // Datapath words
  cl_app_word_t                    rotated;
  cl_lanes_t                       rotated_hard;
  cl_app_word_t                    app_wdata;
  cl_q_word_t                      q_wdata;
  cl_sign_word_t                   sign_wdata;
  cl_min_word_t                    min_wdata;

  cl_ldpc_ctrl #(
      .GROUPS(Groups)
  ) u_ctrl (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .start_i            (decode_start),
      .iter_limit_i       (decode_limit),
      .abort_i            (decode_abort),
      .idle_o             (decode_idle),
      .done_o             (decode_done),
      .iterations_o       (decode_iterations),
      .converged_o        (decode_converged),
      .mem_error_o        (decode_mem_error),
      .mem_o              (decode_mem),
      .pass_read_i        (pass_read),
      .pass_read_column_i (pass_read_column),
      .init_write_i       (init_write),
      .init_write_column_i(init_write_column),
      .app_read_o         (app_read),
      .app_read_column_o  (app_read_column),
      .app_we_o           (emem_req_o.app.we),
      .app_waddr_o        (emem_req_o.app.waddr),
      .app_witer_o        (emem_req_o.app.iter),
      .q_pop_o            (q_pop),
      .q_head_o           (q_head),
      .q_we_o             (emem_req_o.q.we),
      .q_waddr_o          (emem_req_o.q.waddr),
      .q_witer_o          (emem_req_o.q.iter),
      .sign_re_o          (emem_req_o.sign.re),
      .sign_raddr_o       (emem_req_o.sign.raddr),
      .sign_we_o          (emem_req_o.sign.we),
      .sign_waddr_o       (emem_req_o.sign.waddr),
      .sign_witer_o       (emem_req_o.sign.iter),
      .min_re_o           (emem_req_o.row.re),
      .min_raddr_o        (emem_req_o.row.raddr),
      .min_we_o           (emem_req_o.row.we),
      .min_waddr_o        (emem_req_o.row.waddr),
      .min_witer_o        (emem_req_o.row.iter),
      .uncorrected_i      (emem_rsp_i.uncorrected),
      .shift_valid_o      (shift_valid),
      .shift_amount_o     (shift_amount),
      .p1_ctl_o           (p1_ctl),
      .p2_ctl_o           (p2_ctl),
      .stage_ctl_o        (stage_ctl),
      .store_ctl_o        (store_ctl),
      .parity_fail_i      (parity_fail),
      .change_i           (change),
      .stall_o            (stall_o)
  );

  cl_ldpc_shifter #(
      .LANES (CL_Z),
      .LANE_T(cl_app_t),
      .GROUPS(Groups)
  ) u_shifter (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (shift_valid),
      .amount_i(shift_amount),
      .data_i  (emem_rsp_i.app),
      .data_o  (rotated)
  );

  // Lane groups
  for (genvar g = 0; g < Groups; g++) begin : gen_group
    cl_ldpc_lanes #(
        .LANES(GroupLanes)
    ) u_lanes (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .p1_ctl_i         (p1_ctl),
        .p2_ctl_i         (p2_ctl),
        .stage_ctl_i      (stage_ctl),
        .store_ctl_i      (store_ctl),
        .init_read_i      (init_read),
        .app_read_i       (app_read),
        .app_read_column_i(app_read_column),
        .app_re_o         (emem_req_o.app.re[g]),
        .app_raddr_o      (emem_req_o.app.raddr[g]),
        .q_pop_i          (q_pop),
        .q_head_i         (q_head),
        .q_re_o           (emem_req_o.q.re[g]),
        .q_raddr_o        (emem_req_o.q.raddr[g]),
        .app_i            (rotated[g*GroupLanes+:GroupLanes]),
        .sign_i           (emem_rsp_i.sign[g*GroupLanes+:GroupLanes]),
        .min_i            (emem_rsp_i.row[g*GroupLanes+:GroupLanes]),
        .q_i              (emem_rsp_i.q[g*GroupLanes+:GroupLanes]),
        .llr_i            (llr_rd_data_i[g*GroupLanes*CL_LLR_BITS+:GroupLanes*CL_LLR_BITS]),
        .q_o              (q_wdata[g*GroupLanes+:GroupLanes]),
        .sign_o           (sign_wdata[g*GroupLanes+:GroupLanes]),
        .min_o            (min_wdata[g*GroupLanes+:GroupLanes]),
        .app_o            (app_wdata[g*GroupLanes+:GroupLanes]),
        .parity_fail_o    (parity_fail[g]),
        .change_o         (change[g])
    );
  end

  assign emem_req_o.app.wdata = app_wdata;
  assign emem_req_o.app.init = init_write;
  assign emem_req_o.q.wdata = q_wdata;
  assign emem_req_o.sign.wdata = sign_wdata;
  assign emem_req_o.row.wdata = min_wdata;

  always_comb begin
    for (int unsigned r = 0; r < CL_Z; r++) begin
      rotated_hard[r] = cl_ldpc_hard(rotated[r]);
    end
  end

  cl_ldpc_out #(
      .ENGINE(ENGINE)
  ) u_out (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .iter_limit_i        (iter_limit_i),
      .eng_start_valid_i   (eng_start_valid_i),
      .eng_start_ready_o   (eng_start_ready_o),
      .eng_start_i         (eng_start_i),
      .llr_rd_en_o         (llr_rd_en_o),
      .llr_rd_bank_o       (llr_rd_bank_o),
      .llr_rd_column_o     (llr_rd_column_o),
      .llr_rd_data_i       (llr_rd_data_i),
      .llr_rd_uncorrected_i(llr_rd_uncorrected_i),
      .decode_start_o      (decode_start),
      .iter_limit_o        (decode_limit),
      .decode_done_i       (decode_done),
      .iterations_i        (decode_iterations),
      .converged_i         (decode_converged),
      .mem_error_i         (decode_mem_error),
      .mem_i               (decode_mem),
      .decode_abort_o      (decode_abort),
      .decode_idle_i       (decode_idle),
      .abort_i             (emem_rsp_i.abort_req),
      .abort_ack_o         (emem_req_o.abort_ack),
      .pass_read_o         (pass_read),
      .pass_read_column_o  (pass_read_column),
      .init_read_o         (init_read),
      .init_write_o        (init_write),
      .init_write_column_o (init_write_column),
      .hard_i              (rotated_hard),
      .app_uncorrected_i   (emem_rsp_i.uncorrected.app),
      .out_valid_o         (out_valid_o),
      .out_ready_i         (out_ready_i),
      .out_head_o          (out_head_o),
      .out_beat_o          (out_beat_o),
      .decode_done_o       (decode_done_o)
  );

  `CL_ASSERT_KNOWN(cl_ldpc_engine_enables_known, {
                   emem_req_o.app.re, emem_req_o.app.we, emem_req_o.q.re, emem_req_o.q.we,
                   emem_req_o.sign.re, emem_req_o.sign.we, emem_req_o.row.re, emem_req_o.row.we})
  `CL_ASSERT(cl_ldpc_engine_llr_column,
             llr_rd_en_o |-> (llr_rd_column_o < cl_column_t'(CL_COLUMNS)))
  `CL_ASSERT(cl_ldpc_engine_init_quiet, init_write |-> !((|emem_req_o.q.re) || emem_req_o.sign.we))

endmodule
