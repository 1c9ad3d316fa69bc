// Input buffers of the scheduler, two entries per source, closed until the
// cycle after reset
`include "cl_assert.svh"

module cl_sched_in
  import cl_pkg::*;
(
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            up_i,
    input  logic            sense_done_valid_i,
    output logic            sense_done_ready_o,
    input  cl_sense_done_t  sense_done_i,
    input  logic            dmem_evt_valid_i,
    output logic            dmem_evt_ready_o,
    input  cl_dmem_evt_t    dmem_evt_i,
    input  logic            post_result_valid_i,
    output logic            post_result_ready_o,
    input  cl_post_result_t post_result_i,
    input  logic            valley_rsp_valid_i,
    output logic            valley_rsp_ready_o,
    input  cl_valley_rsp_t  valley_rsp_i,
    input  logic            xor_evt_valid_i,
    output logic            xor_evt_ready_o,
    input  cl_xor_evt_t     xor_evt_i,
    output logic            sense_valid_o,
    input  logic            sense_ready_i,
    output cl_sense_done_t  sense_o,
    output logic            dmem_valid_o,
    input  logic            dmem_ready_i,
    output cl_dmem_evt_t    dmem_o,
    output logic            post_valid_o,
    input  logic            post_ready_i,
    output cl_post_result_t post_o,
    output logic            valley_valid_o,
    input  logic            valley_ready_i,
    output cl_valley_rsp_t  valley_o,
    output logic            xor_valid_o,
    input  logic            xor_ready_i,
    output cl_xor_evt_t     xor_o,
    output logic            empty_o
);

  localparam int unsigned Depth = 2;
  localparam int unsigned CountBits = $clog2(Depth + 1);

  logic                 sense_in_push_ready;
  logic                 dmem_in_push_ready;
  logic                 post_in_push_ready;
  logic                 valley_in_push_ready;
  logic                 xor_in_push_ready;
  logic [CountBits-1:0] sense_in_count;
  logic [CountBits-1:0] dmem_in_count;
  logic [CountBits-1:0] post_in_count;
  logic [CountBits-1:0] valley_in_count;
  logic [CountBits-1:0] xor_in_count;

  cl_fifo #(
      .T    (cl_sense_done_t),
      .DEPTH(Depth)
  ) u_sense_in (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(sense_done_valid_i && up_i),
      .push_ready_o(sense_in_push_ready),
      .push_data_i (sense_done_i),
      .pop_valid_o (sense_valid_o),
      .pop_ready_i (sense_ready_i),
      .pop_data_o  (sense_o),
      .count_o     (sense_in_count)
  );

  cl_fifo #(
      .T    (cl_dmem_evt_t),
      .DEPTH(Depth)
  ) u_dmem_in (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(dmem_evt_valid_i && up_i),
      .push_ready_o(dmem_in_push_ready),
      .push_data_i (dmem_evt_i),
      .pop_valid_o (dmem_valid_o),
      .pop_ready_i (dmem_ready_i),
      .pop_data_o  (dmem_o),
      .count_o     (dmem_in_count)
  );

  cl_fifo #(
      .T    (cl_post_result_t),
      .DEPTH(Depth)
  ) u_post_in (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(post_result_valid_i && up_i),
      .push_ready_o(post_in_push_ready),
      .push_data_i (post_result_i),
      .pop_valid_o (post_valid_o),
      .pop_ready_i (post_ready_i),
      .pop_data_o  (post_o),
      .count_o     (post_in_count)
  );

  cl_fifo #(
      .T    (cl_valley_rsp_t),
      .DEPTH(Depth)
  ) u_valley_in (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(valley_rsp_valid_i && up_i),
      .push_ready_o(valley_in_push_ready),
      .push_data_i (valley_rsp_i),
      .pop_valid_o (valley_valid_o),
      .pop_ready_i (valley_ready_i),
      .pop_data_o  (valley_o),
      .count_o     (valley_in_count)
  );

  cl_fifo #(
      .T    (cl_xor_evt_t),
      .DEPTH(Depth)
  ) u_xor_in (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(xor_evt_valid_i && up_i),
      .push_ready_o(xor_in_push_ready),
      .push_data_i (xor_evt_i),
      .pop_valid_o (xor_valid_o),
      .pop_ready_i (xor_ready_i),
      .pop_data_o  (xor_o),
      .count_o     (xor_in_count)
  );

  assign xor_evt_ready_o = xor_in_push_ready && up_i;
  assign sense_done_ready_o = sense_in_push_ready && up_i;
  assign valley_rsp_ready_o = valley_in_push_ready && up_i;
  assign dmem_evt_ready_o = dmem_in_push_ready && up_i;
  assign post_result_ready_o = post_in_push_ready && up_i;

  assign empty_o = (sense_in_count == '0) && (dmem_in_count == '0) && (post_in_count == '0)
      && (valley_in_count == '0) && (xor_in_count == '0);

  `CL_ASSERT(
      cl_sched_in_closed_in_reset,
      !up_i |-> !(sense_done_ready_o || dmem_evt_ready_o || post_result_ready_o || valley_rsp_ready_o || xor_evt_ready_o))

endmodule
