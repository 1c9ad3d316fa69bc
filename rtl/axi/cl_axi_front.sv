// Request front end of one AXI client: request queue and burst splitter
`include "cl_assert.svh"

module cl_axi_front
  import cl_pkg::*;
#(
    parameter int unsigned REQ_DEPTH = 2
) (
    input logic clk_i,
    input logic rst_ni,
    input logic live_i,

    input  logic        req_valid_i,
    output logic        req_ready_o,
    input  cl_axi_req_t req_i,

    output logic                             burst_valid_o,
    input  logic                             burst_ready_i,
    output logic [     CL_AXI_ADDR_BITS-1:0] burst_addr_o,
    output logic [CL_AXI_BURST_LEN_BITS-1:0] burst_len_o,
    output logic                             burst_last_o
);

  logic                                  queue_valid;
  logic                                  queue_ready;
  logic                                  queue_push_ready;
  cl_axi_req_t                           queue_req;
  logic        [$clog2(REQ_DEPTH+1)-1:0] unused_queue_count;

  cl_fifo #(
      .T    (cl_axi_req_t),
      .DEPTH(REQ_DEPTH)
  ) u_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(req_valid_i && live_i),
      .push_ready_o(queue_push_ready),
      .push_data_i (req_i),
      .pop_valid_o (queue_valid),
      .pop_ready_i (queue_ready),
      .pop_data_o  (queue_req),
      .count_o     (unused_queue_count)
  );

  assign req_ready_o = queue_push_ready && live_i;

  cl_axi_split u_split (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_valid_i  (queue_valid),
      .req_ready_o  (queue_ready),
      .req_i        (queue_req),
      .burst_valid_o(burst_valid_o),
      .burst_ready_i(burst_ready_i),
      .burst_addr_o (burst_addr_o),
      .burst_len_o  (burst_len_o),
      .burst_last_o (burst_last_o)
  );

  `CL_ASSERT_KNOWN(cl_axi_front_handshake_known, {req_ready_o, burst_valid_o})

endmodule
