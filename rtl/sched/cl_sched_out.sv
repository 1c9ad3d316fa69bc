// Side outputs and command registers of the scheduler
`include "cl_assert.svh"

module cl_sched_out
  import cl_pkg::*;
(
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            slot_free_push_i,
    input  cl_slot_free_t   slot_free_push_data_i,
    input  logic            hist_push_i,
    input  cl_hist_update_t hist_push_data_i,
    input  logic            log_push_i,
    input  cl_log_t         log_push_data_i,
    output logic            side_room_o,
    output logic            slot_free_valid_o,
    input  logic            slot_free_ready_i,
    output cl_slot_free_t   slot_free_o,
    output logic            hist_upd_valid_o,
    input  logic            hist_upd_ready_i,
    output cl_hist_update_t hist_upd_o,
    output logic            log_valid_o,
    input  logic            log_ready_i,
    output cl_log_t         log_o,
    input  logic            dec_load_i,
    input  cl_dec_req_t     dec_load_data_i,
    input  logic            sense_load_i,
    input  cl_sense_cmd_t   sense_load_data_i,
    input  logic            valley_load_i,
    input  cl_valley_req_t  valley_load_data_i,
    input  logic            xor_load_i,
    input  cl_xor_cmd_t     xor_load_data_i,
    input  logic            cpl_load_i,
    input  cl_cpl_t         cpl_load_data_i,
    input  cl_gen_t         cpl_gen_i,
    output logic            dec_req_valid_o,
    input  logic            dec_req_ready_i,
    output cl_dec_req_t     dec_req_o,
    output logic            sense_cmd_valid_o,
    input  logic            sense_cmd_ready_i,
    output cl_sense_cmd_t   sense_cmd_o,
    output logic            valley_req_valid_o,
    input  logic            valley_req_ready_i,
    output cl_valley_req_t  valley_req_o,
    output logic            xor_cmd_valid_o,
    input  logic            xor_cmd_ready_i,
    output cl_xor_cmd_t     xor_cmd_o,
    output logic            cpl_valid_o,
    input  logic            cpl_ready_i,
    output cl_cpl_t         cpl_o,
    output logic            written_valid_o,
    output cl_jobref_t      written_owner_o
);

  localparam int unsigned SideDepth = 4;
  localparam int unsigned SideCountBits = $clog2(SideDepth + 1);

  logic                     slot_free_push_ready;
  logic [SideCountBits-1:0] slot_free_count;
  logic                     hist_push_ready;
  logic [SideCountBits-1:0] hist_count;
  logic                     log_push_ready;
  logic [SideCountBits-1:0] log_count;

  cl_fifo #(
      .T    (cl_slot_free_t),
      .DEPTH(SideDepth)
  ) u_slot_free_out (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(slot_free_push_i),
      .push_ready_o(slot_free_push_ready),
      .push_data_i (slot_free_push_data_i),
      .pop_valid_o (slot_free_valid_o),
      .pop_ready_i (slot_free_ready_i),
      .pop_data_o  (slot_free_o),
      .count_o     (slot_free_count)
  );

  cl_fifo #(
      .T    (cl_hist_update_t),
      .DEPTH(SideDepth)
  ) u_hist_out (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(hist_push_i),
      .push_ready_o(hist_push_ready),
      .push_data_i (hist_push_data_i),
      .pop_valid_o (hist_upd_valid_o),
      .pop_ready_i (hist_upd_ready_i),
      .pop_data_o  (hist_upd_o),
      .count_o     (hist_count)
  );

  cl_fifo #(
      .T    (cl_log_t),
      .DEPTH(SideDepth)
  ) u_log_out (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(log_push_i),
      .push_ready_o(log_push_ready),
      .push_data_i (log_push_data_i),
      .pop_valid_o (log_valid_o),
      .pop_ready_i (log_ready_i),
      .pop_data_o  (log_o),
      .count_o     (log_count)
  );

  // Two free places, because the event in E1 may push one of its own
  assign side_room_o = (slot_free_count <= SideCountBits'(SideDepth - 2))
      && (hist_count <= SideCountBits'(SideDepth - 2))
      && (log_count <= SideCountBits'(SideDepth - 2));

  // Command registers
  logic           dec_out_valid_q;
  cl_dec_req_t    dec_out_q;
  logic           sense_out_valid_q;
  cl_sense_cmd_t  sense_out_q;
  logic           valley_out_valid_q;
  cl_valley_req_t valley_out_q;
  logic           cpl_out_valid_q;
  cl_cpl_t        cpl_out_q;
  logic           xor_out_valid_q;
  cl_xor_cmd_t    xor_out_q;
  cl_gen_t        cpl_out_gen_q;
  logic           written_valid_q;
  cl_jobref_t     written_owner_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_out_valid_q <= 1'b0;
      sense_out_valid_q <= 1'b0;
      valley_out_valid_q <= 1'b0;
      cpl_out_valid_q <= 1'b0;
      xor_out_valid_q <= 1'b0;
      written_valid_q <= 1'b0;
      written_owner_q <= '0;
    end else begin
      if (dec_load_i) begin
        dec_out_valid_q <= 1'b1;
      end else if (dec_req_ready_i) begin
        dec_out_valid_q <= 1'b0;
      end
      if (sense_load_i) begin
        sense_out_valid_q <= 1'b1;
      end else if (sense_cmd_ready_i) begin
        sense_out_valid_q <= 1'b0;
      end
      if (valley_load_i) begin
        valley_out_valid_q <= 1'b1;
      end else if (valley_req_ready_i) begin
        valley_out_valid_q <= 1'b0;
      end
      if (cpl_load_i) begin
        cpl_out_valid_q <= 1'b1;
      end else if (cpl_ready_i) begin
        cpl_out_valid_q <= 1'b0;
      end
      if (xor_load_i) begin
        xor_out_valid_q <= 1'b1;
      end else if (xor_cmd_ready_i) begin
        xor_out_valid_q <= 1'b0;
      end
      written_valid_q <= cpl_out_valid_q && cpl_ready_i;
      if (cpl_out_valid_q && cpl_ready_i) begin
        written_owner_q <= '{job: cpl_out_q.job, gen: cpl_out_gen_q};
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (dec_load_i) dec_out_q <= dec_load_data_i;
    if (sense_load_i) sense_out_q <= sense_load_data_i;
    if (valley_load_i) valley_out_q <= valley_load_data_i;
    if (xor_load_i) xor_out_q <= xor_load_data_i;
    if (cpl_load_i) begin
      cpl_out_q <= cpl_load_data_i;
      cpl_out_gen_q <= cpl_gen_i;
    end
  end

  assign dec_req_valid_o = dec_out_valid_q;
  assign dec_req_o = dec_out_q;
  assign sense_cmd_valid_o = sense_out_valid_q;
  assign sense_cmd_o = sense_out_q;
  assign valley_req_valid_o = valley_out_valid_q;
  assign valley_req_o = valley_out_q;
  assign xor_cmd_valid_o = xor_out_valid_q;
  assign xor_cmd_o = xor_out_q;
  assign cpl_valid_o = cpl_out_valid_q;
  assign cpl_o = cpl_out_q;
  assign written_valid_o = written_valid_q;
  assign written_owner_o = written_owner_q;


  `CL_ASSERT(cl_sched_out_slot_free_room, slot_free_push_i |-> slot_free_push_ready)
  `CL_ASSERT(cl_sched_out_hist_room, hist_push_i |-> hist_push_ready)
  `CL_ASSERT(cl_sched_out_log_room, log_push_i |-> log_push_ready)
  `CL_ASSERT(cl_sched_out_dec_load_empty, dec_load_i |-> !dec_out_valid_q)
  `CL_ASSERT(cl_sched_out_sense_load_empty, sense_load_i |-> !sense_out_valid_q)
  `CL_ASSERT(cl_sched_out_valley_load_empty, valley_load_i |-> !valley_out_valid_q)
  `CL_ASSERT(cl_sched_out_xor_load_empty, xor_load_i |-> !xor_out_valid_q)
  `CL_ASSERT(cl_sched_out_cpl_load_empty, cpl_load_i |-> !cpl_out_valid_q)
  `CL_ASSERT_STABLE(cl_sched_out_cpl_stable, cpl_valid_o, cpl_ready_i, cpl_o)
  `CL_ASSERT_STABLE(cl_sched_out_sense_cmd_stable, sense_cmd_valid_o, sense_cmd_ready_i,
                    sense_cmd_o)
  `CL_ASSERT_STABLE(cl_sched_out_dec_req_stable, dec_req_valid_o, dec_req_ready_i, dec_req_o)
  `CL_ASSERT_STABLE(cl_sched_out_valley_req_stable, valley_req_valid_o, valley_req_ready_i,
                    valley_req_o)
  `CL_ASSERT_STABLE(cl_sched_out_xor_cmd_stable, xor_cmd_valid_o, xor_cmd_ready_i, xor_cmd_o)
  `CL_ASSERT_STABLE(cl_sched_out_slot_free_stable, slot_free_valid_o, slot_free_ready_i,
                    slot_free_o)
  `CL_ASSERT_STABLE(cl_sched_out_hist_upd_stable, hist_upd_valid_o, hist_upd_ready_i, hist_upd_o)
  `CL_ASSERT_STABLE(cl_sched_out_log_stable, log_valid_o, log_ready_i, log_o)

endmodule
