// Abort of cl_ldpc_ctrl: back to idle in time, with nothing issued or
// streamed after it
`include "fv_assert.svh"

module fv_ldpc_ctrl
  import cl_code_pkg::*;
  import cl_pkg::*;
  import cl_ldpc_pkg::*;
(
    input logic           clk_i,
    input logic           start_i,
    input cl_iter_t       iter_limit_i,
    input logic           abort_i,
    input logic           pass_read_i,
    input cl_column_t     pass_read_column_i,
    input logic           init_write_i,
    input cl_column_t     init_write_column_i,
    input cl_emem_flags_t uncorrected_i,
    input logic           parity_fail_i,
    input logic           change_i
);

  // The engine acknowledges an abort one cycle after the control is idle,
  // and its bound is 12 cycles from the request
  localparam int unsigned IdleBound = 10;
  localparam int unsigned Groups = 1;

  logic rst_ni;

  fv_reset u_reset (
      .clk_i    (clk_i),
      .restart_i(1'b0),
      .rst_no   (rst_ni)
  );

  logic               idle;
  logic               done;
  cl_iter_t           iterations;
  logic               converged;
  logic               mem_error;
  cl_mem_e            mem;
  logic               app_read;
  cl_app_addr_t       app_read_column;
  logic               app_we;
  cl_app_addr_t       app_waddr;
  cl_iter_t           app_witer;
  logic               q_pop;
  cl_q_addr_t         q_head;
  logic               q_we;
  cl_q_addr_t         q_waddr;
  cl_iter_t           q_witer;
  logic               sign_re;
  cl_sign_addr_t      sign_raddr;
  logic               sign_we;
  cl_sign_addr_t      sign_waddr;
  cl_iter_t           sign_witer;
  logic               min_re;
  cl_min_addr_t       min_raddr;
  logic               min_we;
  cl_min_addr_t       min_waddr;
  cl_iter_t           min_witer;
  logic               shift_valid;
  cl_shift_t          shift_amount;
  cl_ldpc_p1_ctl_t    p1_ctl;
  cl_ldpc_p2_ctl_t    p2_ctl;
  cl_ldpc_stage_ctl_t stage_ctl;
  cl_ldpc_store_ctl_t store_ctl;
  logic               stall;

  // The engine starts a decode only when idle, with a limit of 1 to 20, runs
  // the output pass and initialization only when idle, and aborts a decode
  // once, while it runs
  logic               aborted_q;
  logic               start;
  logic               abort;
  logic               pass_read;
  logic               init_write;
  cl_iter_t           limit;

  assign start = start_i && idle;
  assign limit = ((iter_limit_i == '0) || (iter_limit_i > cl_iter_t'(CL_ITER_MAX))) ? cl_iter_t'(1)
                                                                                   : iter_limit_i;
  assign abort = abort_i && !idle && !aborted_q;
  assign pass_read = pass_read_i && idle && !start_i;
  assign init_write = init_write_i && idle && !pass_read;

  cl_ldpc_ctrl #(
      .GROUPS(Groups)
  ) u_ctrl (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .start_i            (start),
      .iter_limit_i       (limit),
      .abort_i            (abort),
      .idle_o             (idle),
      .done_o             (done),
      .iterations_o       (iterations),
      .converged_o        (converged),
      .mem_error_o        (mem_error),
      .mem_o              (mem),
      .pass_read_i        (pass_read),
      .pass_read_column_i (pass_read_column_i),
      .init_write_i       (init_write),
      .init_write_column_i(init_write_column_i),
      .app_read_o         (app_read),
      .app_read_column_o  (app_read_column),
      .app_we_o           (app_we),
      .app_waddr_o        (app_waddr),
      .app_witer_o        (app_witer),
      .q_pop_o            (q_pop),
      .q_head_o           (q_head),
      .q_we_o             (q_we),
      .q_waddr_o          (q_waddr),
      .q_witer_o          (q_witer),
      .sign_re_o          (sign_re),
      .sign_raddr_o       (sign_raddr),
      .sign_we_o          (sign_we),
      .sign_waddr_o       (sign_waddr),
      .sign_witer_o       (sign_witer),
      .min_re_o           (min_re),
      .min_raddr_o        (min_raddr),
      .min_we_o           (min_we),
      .min_waddr_o        (min_waddr),
      .min_witer_o        (min_witer),
      .uncorrected_i      (uncorrected_i),
      .shift_valid_o      (shift_valid),
      .shift_amount_o     (shift_amount),
      .p1_ctl_o           (p1_ctl),
      .p2_ctl_o           (p2_ctl),
      .stage_ctl_o        (stage_ctl),
      .store_ctl_o        (store_ctl),
      .parity_fail_i      (parity_fail_i),
      .change_i           (change_i),
      .stall_o            (stall)
  );

  // Cycles since the abort, until idle
  logic [3:0] since_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      aborted_q <= 1'b0;
      since_q   <= '0;
    end else begin
      if (abort) begin
        aborted_q <= 1'b1;
        since_q   <= 4'd1;
      end else if (idle) begin
        aborted_q <= 1'b0;
        since_q   <= '0;
      end else if (aborted_q && (since_q != '1)) begin
        since_q <= since_q + 1'b1;
      end
    end
  end

  // After the abort cycle: no APP read for an edge, no Q FIFO read, no done,
  // and idle within IdleBound cycles
  logic quiet;
  logic in_time;
  assign quiet   = !aborted_q || (!done && (idle || !(app_read || q_pop)));
  assign in_time = !aborted_q || idle || (since_q < 4'(IdleBound));

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      assert (quiet);
      assert (in_time);
      // Induction strengthening: an abort leads to StAbort, which has
      // stopped the stream
      if (aborted_q) begin
        assert ((u_ctrl.state_q == 3'd3) || (u_ctrl.state_q == 3'd0));
      end
      if (u_ctrl.state_q == 3'd3) begin
        assert (aborted_q && !u_ctrl.p2_active_q);
      end
    end
  end
`else
  `FV_ASSERT(fv_ldpc_ctrl_quiet, quiet)
  `FV_ASSERT(fv_ldpc_ctrl_in_time, in_time)
`endif

  wire unused_outputs;
  assign unused_outputs = ^{iterations, converged, mem_error, mem, app_read_column, app_we,
                            app_waddr, app_witer, q_head, q_we, q_waddr, q_witer, sign_re,
                            sign_raddr, sign_we, sign_waddr, sign_witer, min_re, min_raddr,
                            min_we, min_waddr, min_witer, shift_valid, shift_amount, p1_ctl,
                            p2_ctl, stage_ctl, store_ctl, stall};

endmodule
