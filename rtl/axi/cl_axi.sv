// AXI4 manager for the buffer interface
//
// Two read clients (decode input loader, stripe reader) and two write
// clients (sense staging, data out) share one 256-bit AXI4 port, each with
// its own ID, so each client sees its own responses in order. Requests are
// split into INCR bursts of up to 16 beats within 4 KB. Up to 32 bursts are
// outstanding, each client having 4 reserved and at most 24. A write burst
// is issued only with all its data buffered and a read burst only with room
// for all its data, so the W and R channels never wait on a client.
`include "cl_assert.svh"

module cl_axi
  import cl_pkg::*;
#(
    parameter int unsigned OUTSTANDING = 32,
    parameter int unsigned RESERVED = 4,
    parameter int unsigned CAP = 24,
    parameter int unsigned RD_BUFFER_BEATS = 64,
    parameter int unsigned WR_BUFFER_BEATS = 32
) (
    input logic clk_i,
    input logic rst_ni,

    output logic                        m_axi_awvalid_o,
    input  logic                        m_axi_awready_i,
    output logic [  CL_AXI_ID_BITS-1:0] m_axi_awid_o,
    output logic [CL_AXI_ADDR_BITS-1:0] m_axi_awaddr_o,
    output logic [                 7:0] m_axi_awlen_o,
    output logic [                 2:0] m_axi_awsize_o,
    output logic [                 1:0] m_axi_awburst_o,
    output logic [                 3:0] m_axi_awcache_o,
    output logic [                 2:0] m_axi_awprot_o,
    output logic                        m_axi_wvalid_o,
    input  logic                        m_axi_wready_i,
    output logic [CL_AXI_DATA_BITS-1:0] m_axi_wdata_o,
    output logic [CL_AXI_STRB_BITS-1:0] m_axi_wstrb_o,
    output logic                        m_axi_wlast_o,
    input  logic                        m_axi_bvalid_i,
    output logic                        m_axi_bready_o,
    input  logic [  CL_AXI_ID_BITS-1:0] m_axi_bid_i,
    input  logic [                 1:0] m_axi_bresp_i,
    output logic                        m_axi_arvalid_o,
    input  logic                        m_axi_arready_i,
    output logic [  CL_AXI_ID_BITS-1:0] m_axi_arid_o,
    output logic [CL_AXI_ADDR_BITS-1:0] m_axi_araddr_o,
    output logic [                 7:0] m_axi_arlen_o,
    output logic [                 2:0] m_axi_arsize_o,
    output logic [                 1:0] m_axi_arburst_o,
    output logic [                 3:0] m_axi_arcache_o,
    output logic [                 2:0] m_axi_arprot_o,
    input  logic                        m_axi_rvalid_i,
    output logic                        m_axi_rready_o,
    input  logic [  CL_AXI_ID_BITS-1:0] m_axi_rid_i,
    input  logic [CL_AXI_DATA_BITS-1:0] m_axi_rdata_i,
    input  logic [                 1:0] m_axi_rresp_i,
    input  logic                        m_axi_rlast_i,

    input  logic        [CL_RD_CLIENTS-1:0] rd_req_valid_i,
    output logic        [CL_RD_CLIENTS-1:0] rd_req_ready_o,
    input  cl_axi_req_t [CL_RD_CLIENTS-1:0] rd_req_i,
    output logic        [CL_RD_CLIENTS-1:0] rd_data_valid_o,
    input  logic        [CL_RD_CLIENTS-1:0] rd_data_ready_i,
    output cl_beat_t    [CL_RD_CLIENTS-1:0] rd_data_o,
    output logic        [CL_RD_CLIENTS-1:0] rd_data_last_o,
    output logic        [CL_RD_CLIENTS-1:0] rd_data_error_o,

    input  logic        [CL_WR_CLIENTS-1:0] wr_req_valid_i,
    output logic        [CL_WR_CLIENTS-1:0] wr_req_ready_o,
    input  cl_axi_req_t [CL_WR_CLIENTS-1:0] wr_req_i,
    input  logic        [CL_WR_CLIENTS-1:0] wr_data_valid_i,
    output logic        [CL_WR_CLIENTS-1:0] wr_data_ready_o,
    input  cl_beat_t    [CL_WR_CLIENTS-1:0] wr_data_i,
    output logic        [CL_WR_CLIENTS-1:0] wr_resp_valid_o,
    input  logic        [CL_WR_CLIENTS-1:0] wr_resp_ready_i,
    output logic        [CL_WR_CLIENTS-1:0] wr_resp_error_o,

    output logic axi_error_o
);

  localparam logic [2:0] BeatSize = 3'($clog2(CL_AXI_STRB_BITS));
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [3:0] CacheModifiableBufferable = 4'b0011;

  logic                     live_q;
  logic [CL_RD_CLIENTS-1:0] rd_allow;
  logic [CL_RD_CLIENTS-1:0] rd_issue;
  logic [CL_RD_CLIENTS-1:0] rd_done;
  logic                     rd_error;
  logic [CL_WR_CLIENTS-1:0] wr_allow;
  logic [CL_WR_CLIENTS-1:0] wr_issue;
  logic [CL_WR_CLIENTS-1:0] wr_done;
  logic                     wr_error;
  logic                     error_pending_q;
  logic                     error_q;
  logic [              1:0] errors_now;

  // No transfer is accepted in the first cycle after reset release
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  cl_axi_credit #(
      .OUTSTANDING(OUTSTANDING),
      .RESERVED   (RESERVED),
      .CAP        (CAP)
  ) u_credit (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .rd_issue_i(rd_issue),
      .rd_done_i (rd_done),
      .rd_allow_o(rd_allow),
      .wr_issue_i(wr_issue),
      .wr_done_i (wr_done),
      .wr_allow_o(wr_allow)
  );

  cl_axi_rd #(
      .BUFFER_BEATS(RD_BUFFER_BEATS)
  ) u_rd (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .live_i         (live_q),
      .m_axi_arvalid_o(m_axi_arvalid_o),
      .m_axi_arready_i(m_axi_arready_i),
      .m_axi_arid_o   (m_axi_arid_o),
      .m_axi_araddr_o (m_axi_araddr_o),
      .m_axi_arlen_o  (m_axi_arlen_o),
      .m_axi_rvalid_i (m_axi_rvalid_i),
      .m_axi_rready_o (m_axi_rready_o),
      .m_axi_rid_i    (m_axi_rid_i),
      .m_axi_rdata_i  (m_axi_rdata_i),
      .m_axi_rresp_i  (m_axi_rresp_i),
      .m_axi_rlast_i  (m_axi_rlast_i),
      .rd_req_valid_i (rd_req_valid_i),
      .rd_req_ready_o (rd_req_ready_o),
      .rd_req_i       (rd_req_i),
      .rd_data_valid_o(rd_data_valid_o),
      .rd_data_ready_i(rd_data_ready_i),
      .rd_data_o      (rd_data_o),
      .rd_data_last_o (rd_data_last_o),
      .rd_data_error_o(rd_data_error_o),
      .allow_i        (rd_allow),
      .issue_o        (rd_issue),
      .done_o         (rd_done),
      .error_o        (rd_error)
  );

  cl_axi_wr #(
      .BUFFER_BEATS(WR_BUFFER_BEATS),
      .OUTSTANDING (OUTSTANDING),
      .CAP         (CAP)
  ) u_wr (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .live_i         (live_q),
      .m_axi_awvalid_o(m_axi_awvalid_o),
      .m_axi_awready_i(m_axi_awready_i),
      .m_axi_awid_o   (m_axi_awid_o),
      .m_axi_awaddr_o (m_axi_awaddr_o),
      .m_axi_awlen_o  (m_axi_awlen_o),
      .m_axi_wvalid_o (m_axi_wvalid_o),
      .m_axi_wready_i (m_axi_wready_i),
      .m_axi_wdata_o  (m_axi_wdata_o),
      .m_axi_wlast_o  (m_axi_wlast_o),
      .m_axi_bvalid_i (m_axi_bvalid_i),
      .m_axi_bready_o (m_axi_bready_o),
      .m_axi_bid_i    (m_axi_bid_i),
      .m_axi_bresp_i  (m_axi_bresp_i),
      .wr_req_valid_i (wr_req_valid_i),
      .wr_req_ready_o (wr_req_ready_o),
      .wr_req_i       (wr_req_i),
      .wr_data_valid_i(wr_data_valid_i),
      .wr_data_ready_o(wr_data_ready_o),
      .wr_data_i      (wr_data_i),
      .wr_resp_valid_o(wr_resp_valid_o),
      .wr_resp_ready_i(wr_resp_ready_i),
      .wr_resp_error_o(wr_resp_error_o),
      .hold_b_i       (error_pending_q),
      .allow_i        (wr_allow),
      .issue_o        (wr_issue),
      .done_o         (wr_done),
      .error_o        (wr_error)
  );

  // Fixed burst attributes
  assign m_axi_awsize_o = BeatSize;
  assign m_axi_awburst_o = BurstIncr;
  assign m_axi_awcache_o = CacheModifiableBufferable;
  assign m_axi_awprot_o = '0;
  assign m_axi_wstrb_o = '1;
  assign m_axi_arsize_o = BeatSize;
  assign m_axi_arburst_o = BurstIncr;
  assign m_axi_arcache_o = CacheModifiableBufferable;
  assign m_axi_arprot_o = '0;

  // Error pulses
  //
  // A failed read burst and a failed write burst can end in the same cycle,
  // but the error output counts one per cycle. The second one is reported a
  // cycle later, and B is held off meanwhile so that at most one waits.
  assign errors_now = 2'(rd_error) + 2'(wr_error) + 2'(error_pending_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_q <= 1'b0;
      error_pending_q <= 1'b0;
    end else begin
      error_q <= (errors_now != '0);
      error_pending_q <= (errors_now > 2'd1);
    end
  end

  assign axi_error_o = error_q;

  `CL_ASSERT(cl_axi_errors_bounded, errors_now <= 2'd2)
  `CL_ASSERT(cl_axi_one_read_issue, $onehot0(rd_issue))
  `CL_ASSERT(cl_axi_one_write_issue, $onehot0(wr_issue))
`ifndef CL_NO_ASSERT
  logic outputs_quiet;
  assign outputs_quiet = !(m_axi_awvalid_o || m_axi_wvalid_o || m_axi_arvalid_o || m_axi_bready_o
                           || m_axi_rready_o || axi_error_o);
  `CL_ASSERT(cl_axi_quiet_before_live, !live_q |-> outputs_quiet)
`endif

endmodule
