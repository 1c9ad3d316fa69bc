// Read side of the AXI4 manager
//
// Each read client has a request front end and a read buffer. A burst is
// issued only when its client's buffer has room for all its beats, which is
// reserved as the burst is issued. R beats are registered once and then
// routed to the buffer named by RID.
`include "cl_assert.svh"

module cl_axi_rd
  import cl_pkg::*;
#(
    parameter int unsigned BUFFER_BEATS = 64,
    parameter int unsigned RECORDS = 32,
    parameter int unsigned REQ_DEPTH = 2
) (
    input logic clk_i,
    input logic rst_ni,
    input logic live_i,

    output logic                            m_axi_arvalid_o,
    input  logic                            m_axi_arready_i,
    output logic     [  CL_AXI_ID_BITS-1:0] m_axi_arid_o,
    output logic     [CL_AXI_ADDR_BITS-1:0] m_axi_araddr_o,
    output logic     [                 7:0] m_axi_arlen_o,
    input  logic                            m_axi_rvalid_i,
    output logic                            m_axi_rready_o,
    input  logic     [  CL_AXI_ID_BITS-1:0] m_axi_rid_i,
    input  cl_beat_t                        m_axi_rdata_i,
    input  logic     [                 1:0] m_axi_rresp_i,
    input  logic                            m_axi_rlast_i,

    input  logic        [CL_RD_CLIENTS-1:0] rd_req_valid_i,
    output logic        [CL_RD_CLIENTS-1:0] rd_req_ready_o,
    input  cl_axi_req_t [CL_RD_CLIENTS-1:0] rd_req_i,
    output logic        [CL_RD_CLIENTS-1:0] rd_data_valid_o,
    input  logic        [CL_RD_CLIENTS-1:0] rd_data_ready_i,
    output cl_beat_t    [CL_RD_CLIENTS-1:0] rd_data_o,
    output logic        [CL_RD_CLIENTS-1:0] rd_data_last_o,
    output logic        [CL_RD_CLIENTS-1:0] rd_data_error_o,

    input  logic [CL_RD_CLIENTS-1:0] allow_i,
    output logic [CL_RD_CLIENTS-1:0] issue_o,
    output logic [CL_RD_CLIENTS-1:0] done_o,
    output logic                     error_o
);

  localparam int unsigned FreeBits = $clog2(BUFFER_BEATS + 1);

  typedef logic [FreeBits-1:0] free_t;

  // Request side
  logic     [ CL_RD_CLIENTS-1:0]                            grant;
  logic     [ CL_RD_CLIENTS-1:0][CL_AXI_BURST_LEN_BITS-1:0] burst_len;
  logic     [ CL_RD_CLIENTS-1:0]                            burst_last;
  free_t    [ CL_RD_CLIENTS-1:0]                            free;
  logic     [ CL_RD_CLIENTS-1:0]                            record_space;

  // R input stage and routing
  logic                                                     r_take;
  logic                                                     r_valid_q;
  logic     [CL_AXI_ID_BITS-1:0]                            r_id_q;
  cl_beat_t                                                 r_data_q;
  logic                                                     r_error_q;
  logic                                                     r_last_q;
  logic     [ CL_RD_CLIENTS-1:0]                            beat_valid;
  logic     [ CL_RD_CLIENTS-1:0]                            burst_error;

  // The EXOKAY bit is not used
  wire                                                      unused_resp;
  assign unused_resp = m_axi_rresp_i[0];

  // Request fronts and AR channel
  cl_axi_request #(
      .CLIENTS  (CL_RD_CLIENTS),
      .REQ_DEPTH(REQ_DEPTH),
      .ROOM_BITS(FreeBits)
  ) u_request (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .live_i        (live_i),
      .req_valid_i   (rd_req_valid_i),
      .req_ready_o   (rd_req_ready_o),
      .req_i         (rd_req_i),
      .allow_i       (allow_i),
      .record_space_i(record_space),
      .room_i        (free),
      .grant_o       (grant),
      .burst_len_o   (burst_len),
      .burst_last_o  (burst_last),
      .valid_o       (m_axi_arvalid_o),
      .ready_i       (m_axi_arready_i),
      .id_o          (m_axi_arid_o),
      .addr_o        (m_axi_araddr_o),
      .len_o         (m_axi_arlen_o)
  );

  for (genvar c = 0; c < CL_RD_CLIENTS; c++) begin : g_client
    cl_axi_rd_buffer #(
        .BEATS  (BUFFER_BEATS),
        .RECORDS(RECORDS)
    ) u_buffer (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .free_o        (free[c]),
        .record_space_o(record_space[c]),
        .reserve_i     (grant[c]),
        .reserve_len_i (burst_len[c]),
        .reserve_last_i(burst_last[c]),
        .beat_valid_i  (beat_valid[c]),
        .beat_data_i   (r_data_q),
        .beat_error_i  (r_error_q),
        .beat_last_i   (r_last_q),
        .burst_error_o (burst_error[c]),
        .data_valid_o  (rd_data_valid_o[c]),
        .data_ready_i  (rd_data_ready_i[c]),
        .data_o        (rd_data_o[c]),
        .data_last_o   (rd_data_last_o[c]),
        .data_error_o  (rd_data_error_o[c])
    );
  end

  // R channel never stalls, the buffers hold every issued beat
  assign m_axi_rready_o = live_i;
  assign r_take = m_axi_rvalid_i && m_axi_rready_o;

  // R beats are registered before they reach the buffer RAMs, so that no
  // RAM pin is driven straight from a port. This returns a burst's credit a
  // cycle later.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
      r_id_q <= '0;
      r_error_q <= 1'b0;
      r_last_q <= 1'b0;
    end else begin
      r_valid_q <= r_take;
      if (r_take) begin
        r_id_q <= m_axi_rid_i;
        r_error_q <= m_axi_rresp_i[1];
        r_last_q <= m_axi_rlast_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    r_data_q <= m_axi_rdata_i;
  end

  always_comb begin
    for (int unsigned c = 0; c < CL_RD_CLIENTS; c++) begin
      beat_valid[c] = r_valid_q && (r_id_q == CL_AXI_ID_BITS'(c));
    end
  end

  assign issue_o = grant;
  assign done_o  = beat_valid & {CL_RD_CLIENTS{r_last_q}};
  assign error_o = ((done_o & burst_error) != '0);

  `CL_ASSERT(cl_axi_rd_rid_known, r_take |-> (32'(m_axi_rid_i) < CL_RD_CLIENTS))
  `CL_ASSERT(cl_axi_rd_stage_routed, r_valid_q |-> $onehot(beat_valid))
  `CL_ASSERT(cl_axi_rd_quiet_before_live,
             !live_i |-> !(m_axi_arvalid_o || m_axi_rready_o || (rd_req_ready_o != '0)))
  for (genvar c = 0; c < CL_RD_CLIENTS; c++) begin : g_client_check
    `CL_ASSERT_STABLE(cl_axi_rd_req_stable, rd_req_valid_i[c], rd_req_ready_o[c], rd_req_i[c])
  end

endmodule
