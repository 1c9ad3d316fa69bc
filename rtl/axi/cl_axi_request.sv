// Request side of the AR or AW channel
//
// Each client has a request queue and a burst splitter. A client's burst
// competes for the address register only when the credit block allows it,
// its client has a record free for the response, and the client's buffer
// room exceeds the burst length (a burst of len takes len + 1 beats).
`include "cl_assert.svh"

module cl_axi_request
  import cl_pkg::*;
#(
    parameter int unsigned CLIENTS   = 2,
    parameter int unsigned REQ_DEPTH = 2,
    parameter int unsigned ROOM_BITS = 7
) (
    input logic clk_i,
    input logic rst_ni,
    input logic live_i,

    input  logic        [CLIENTS-1:0] req_valid_i,
    output logic        [CLIENTS-1:0] req_ready_o,
    input  cl_axi_req_t [CLIENTS-1:0] req_i,

    input  logic [CLIENTS-1:0]                            allow_i,
    input  logic [CLIENTS-1:0]                            record_space_i,
    input  logic [CLIENTS-1:0][            ROOM_BITS-1:0] room_i,
    output logic [CLIENTS-1:0]                            grant_o,
    output logic [CLIENTS-1:0][CL_AXI_BURST_LEN_BITS-1:0] burst_len_o,
    output logic [CLIENTS-1:0]                            burst_last_o,

    output logic                        valid_o,
    input  logic                        ready_i,
    output logic [  CL_AXI_ID_BITS-1:0] id_o,
    output logic [CL_AXI_ADDR_BITS-1:0] addr_o,
    output logic [                 7:0] len_o
);

  typedef logic [ROOM_BITS-1:0] room_t;

  logic [CLIENTS-1:0]                       burst_valid;
  logic [CLIENTS-1:0][CL_AXI_ADDR_BITS-1:0] burst_addr;
  logic [CLIENTS-1:0]                       eligible;

  for (genvar c = 0; c < CLIENTS; c++) begin : g_client
    cl_axi_front #(
        .REQ_DEPTH(REQ_DEPTH)
    ) u_front (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .live_i       (live_i),
        .req_valid_i  (req_valid_i[c]),
        .req_ready_o  (req_ready_o[c]),
        .req_i        (req_i[c]),
        .burst_valid_o(burst_valid[c]),
        .burst_ready_i(grant_o[c]),
        .burst_addr_o (burst_addr[c]),
        .burst_len_o  (burst_len_o[c]),
        .burst_last_o (burst_last_o[c])
    );

    assign eligible[c] = burst_valid[c] && allow_i[c] && record_space_i[c]
                         && (room_t'(burst_len_o[c]) < room_i[c]);
  end

  cl_axi_addr #(
      .CLIENTS(CLIENTS)
  ) u_addr (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .eligible_i(eligible),
      .addr_i    (burst_addr),
      .len_i     (burst_len_o),
      .grant_o   (grant_o),
      .valid_o   (valid_o),
      .ready_i   (ready_i),
      .id_o      (id_o),
      .addr_o    (addr_o),
      .len_o     (len_o)
  );

  `CL_ASSERT(cl_axi_request_quiet_before_live, !live_i |-> !(valid_o || (req_ready_o != '0)))

endmodule
