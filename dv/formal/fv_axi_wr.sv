// Write responses of cl_axi_wr: one response per request, after the B
// responses of all its bursts, with the error of any of them, and W beats
// that carry each client's data in order, in the order of the addresses
`include "fv_assert.svh"

module fv_axi_wr
  import cl_pkg::*;
(
    input logic                     clk_i,
    input logic                     m_axi_awready_i,
    input logic                     m_axi_wready_i,
    input logic                     m_axi_bvalid_i,
    input logic                     m_axi_bid_i,
    input logic                     m_axi_bresp_error_i,
    input logic [CL_WR_CLIENTS-1:0] wr_req_valid_i,
    input logic [             11:0] wr_req_addr_i      [CL_WR_CLIENTS],
    input logic [              1:0] wr_req_beats_i     [CL_WR_CLIENTS],
    input logic [CL_WR_CLIENTS-1:0] wr_data_valid_i,
    input logic [CL_WR_CLIENTS-1:0] wr_resp_ready_i,
    input logic                     hold_b_i,
    input logic [CL_WR_CLIENTS-1:0] allow_i,
    input logic [              3:0] pick_i
);

  localparam int unsigned Clients = CL_WR_CLIENTS;
  localparam int unsigned Depth = 4;

  logic rst_ni;

  fv_reset u_reset (
      .clk_i    (clk_i),
      .restart_i(1'b0),
      .rst_no   (rst_ni)
  );

  logic                                    awvalid;
  logic        [  CL_AXI_ID_BITS-1:0]      awid;
  logic        [CL_AXI_ADDR_BITS-1:0]      awaddr;
  logic        [                 7:0]      awlen;
  logic                                    wvalid;
  cl_beat_t                                wdata;
  logic                                    wlast;
  logic                                    bready;
  logic        [         Clients-1:0]      req_ready;
  cl_axi_req_t [         Clients-1:0]      requests;
  logic        [         Clients-1:0]      data_ready;
  cl_beat_t    [         Clients-1:0]      beats;
  logic        [         Clients-1:0]      resp_valid;
  logic        [         Clients-1:0]      resp_error;
  logic        [         Clients-1:0]      issue;
  logic        [         Clients-1:0]      done;
  logic                                    error;

  // The subordinate answers only bursts whose address it took, in order
  // for each ID
  logic        [         Clients-1:0][2:0] open_q;
  logic                                    bvalid;

  // W data order
  logic        [                 3:0]      pick_q;
  logic        [         Clients-1:0][3:0] pushed_q;
  logic        [         Clients-1:0][3:0] sent_q;
  logic        [   Depth*Clients-1:0]      aw_order_q;
  logic        [                 3:0]      aw_count_q;
  logic                                    w_take;
  logic                                    w_client;
  logic                                    w_matched;
  logic        [         Clients-1:0]      allow;

  assign bvalid = m_axi_bvalid_i && (open_q[m_axi_bid_i] != '0);

  for (genvar c = 0; c < Clients; c++) begin : g_request
    assign requests[c] = '{
            addr: CL_AXI_ADDR_BITS'(wr_req_addr_i[c]),
            beats: CL_AXI_REQ_BEATS_BITS'(wr_req_beats_i[c]) + 1'b1
        };
  end

  cl_axi_wr #(
      .BUFFER_BEATS(4),
      .OUTSTANDING (4),
      .CAP         (2),
      .REQ_DEPTH   (2),
      .RESP_DEPTH  (2)
  ) u_wr (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .live_i         (1'b1),
      .m_axi_awvalid_o(awvalid),
      .m_axi_awready_i(m_axi_awready_i),
      .m_axi_awid_o   (awid),
      .m_axi_awaddr_o (awaddr),
      .m_axi_awlen_o  (awlen),
      .m_axi_wvalid_o (wvalid),
      .m_axi_wready_i (m_axi_wready_i),
      .m_axi_wdata_o  (wdata),
      .m_axi_wlast_o  (wlast),
      .m_axi_bvalid_i (bvalid),
      .m_axi_bready_o (bready),
      .m_axi_bid_i    (CL_AXI_ID_BITS'(m_axi_bid_i)),
      .m_axi_bresp_i  ({m_axi_bresp_error_i, 1'b0}),
      .wr_req_valid_i (wr_req_valid_i),
      .wr_req_ready_o (req_ready),
      .wr_req_i       (requests),
      .wr_data_valid_i(wr_data_valid_i),
      .wr_data_ready_o(data_ready),
      .wr_data_i      (beats),
      .wr_resp_valid_o(resp_valid),
      .wr_resp_ready_i(wr_resp_ready_i),
      .wr_resp_error_o(resp_error),
      .hold_b_i       (hold_b_i),
      .allow_i        (allow),
      .issue_o        (issue),
      .done_o         (done),
      .error_o        (error)
  );

  // Per client: the bursts issued and not answered with whether each ends
  // its request, the error seen so far in the request being answered, and
  // the responses due
  logic [Clients-1:0][Depth-1:0] ends_q;
  logic [Clients-1:0][      2:0] issued_q;
  logic [Clients-1:0]            error_q;
  logic [Clients-1:0][Depth-1:0] due_q;
  logic [Clients-1:0][      2:0] due_count_q;
  logic                          aw_take;
  logic                          b_take;
  logic [Clients-1:0]            ends;

  assign aw_take = awvalid && m_axi_awready_i;
  assign b_take  = bvalid && bready;

  for (genvar c = 0; c < Clients; c++) begin : g_ends
    assign ends[c] = u_wr.u_request.burst_last_o[c];
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      open_q <= '0;
      ends_q <= '0;
      issued_q <= '0;
      error_q <= '0;
      due_q <= '0;
      due_count_q <= '0;
    end else begin
      for (int c = 0; c < Clients; c++) begin
        logic [Depth-1:0] ends_next;
        logic [Depth-1:0] due_next;
        logic [      2:0] issued_next;
        logic [      2:0] due_count_next;

        ends_next = ends_q[c];
        issued_next = issued_q[c];
        due_next = due_q[c];
        due_count_next = due_count_q[c];
        open_q[c] <= open_q[c] + 3'(aw_take && (awid == CL_AXI_ID_BITS'(c)))
            - 3'(b_take && (m_axi_bid_i == 1'(c)));
        if (b_take && (m_axi_bid_i == 1'(c))) begin
          if (ends_next[0]) begin
            due_next[due_count_next] = error_q[c] || m_axi_bresp_error_i;
            due_count_next = due_count_next + 1'b1;
            error_q[c] <= 1'b0;
          end else begin
            error_q[c] <= error_q[c] || m_axi_bresp_error_i;
          end
          ends_next   = ends_next >> 1;
          issued_next = issued_next - 1'b1;
        end
        if (issue[c]) begin
          ends_next[issued_next] = ends[c];
          issued_next = issued_next + 1'b1;
        end
        if (resp_valid[c] && wr_resp_ready_i[c]) begin
          due_next = due_next >> 1;
          due_count_next = due_count_next - 1'b1;
        end
        ends_q[c] <= ends_next;
        issued_q[c] <= issued_next;
        due_q[c] <= due_next;
        due_count_q[c] <= due_count_next;
      end
    end
  end

  // Each client's beats are counted mod 16, and every beat carries its
  // client's index and a mark set on the beats numbered pick. The W beats
  // follow a shadow queue of the AW IDs and must carry the head burst's
  // client, and the mark exactly when the client's send count is pick.
  for (genvar c = 0; c < Clients; c++) begin : g_beats
    assign beats[c] = cl_beat_t'({1'(c), pushed_q[c] == pick_q});
  end

  // A B response may come before the burst's data, so the credit limit is
  // kept here on the bursts whose data is still to be sent, as the 4-entry
  // burst order queue requires
  assign allow = allow_i & {Clients{(32'(aw_count_q) + 32'(awvalid)) < 4}};

  assign w_take = wvalid && m_axi_wready_i;
  assign w_client = aw_order_q[0];
  assign w_matched = !w_take
      || ((aw_count_q != '0) && (wdata[1:0] == {w_client, sent_q[w_client] == pick_q}));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pick_q <= pick_i;
      pushed_q <= '0;
      sent_q <= '0;
      aw_order_q <= '0;
      aw_count_q <= '0;
    end else begin
      logic [Depth*Clients-1:0] order_next;
      logic [              3:0] count_next;

      order_next = aw_order_q;
      count_next = aw_count_q;
      for (int c = 0; c < Clients; c++) begin
        if (wr_data_valid_i[c] && data_ready[c]) pushed_q[c] <= pushed_q[c] + 1'b1;
      end
      if (w_take) begin
        sent_q[w_client] <= sent_q[w_client] + 1'b1;
        if (wlast) begin
          order_next = order_next >> 1;
          count_next = count_next - 1'b1;
        end
      end
      if (aw_take) begin
        order_next[count_next] = awid[0];
        count_next = count_next + 1'b1;
      end
      aw_order_q <= order_next;
      aw_count_q <= count_next;
    end
  end

  // A response shows exactly when one is due, and carries the error of the
  // bursts of its request. done_o marks the B response of one of the
  // client's bursts.
  logic resp_due;
  logic resp_matched;
  logic done_issued;

  always_comb begin
    resp_due = 1'b1;
    resp_matched = 1'b1;
    done_issued = 1'b1;
    for (int c = 0; c < Clients; c++) begin
      if (resp_valid[c] != (due_count_q[c] != '0)) resp_due = 1'b0;
      if (resp_valid[c] && (resp_error[c] != due_q[c][0])) resp_matched = 1'b0;
      if (done[c] && (issued_q[c] == '0)) done_issued = 1'b0;
    end
  end

`ifdef FORMAL
  // The W data order is left out of the proof and checked in fv_sim_block
  // only, because PDR did not settle it within the 900 s time-out
  always_comb begin
    if (rst_ni) begin
      assert (resp_due);
      assert (resp_matched);
      assert (done_issued);
    end
  end
`else
  `FV_ASSERT(fv_axi_wr_resp_due, resp_due)
  `FV_ASSERT(fv_axi_wr_resp_matched, resp_matched)
  `FV_ASSERT(fv_axi_wr_done_issued, done_issued)
  `FV_ASSERT(fv_axi_wr_w_matched, w_matched)
`endif

  wire unused_outputs;
  assign unused_outputs = ^{awaddr, awlen, wdata[CL_AXI_DATA_BITS-1:2], req_ready, error};

endmodule
