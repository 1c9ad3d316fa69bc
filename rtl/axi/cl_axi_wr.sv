// Write side of the AXI4 manager
//
// Each write client has a request front end and a write buffer. A burst is
// issued once all its beats are buffered. The W engine follows AW order
// through a queue of issued bursts and reads one beat per cycle from the
// owning buffer. B responses are matched to their client by BID and folded
// into one response per request, with the error set if any of its bursts
// failed.
`include "cl_assert.svh"

module cl_axi_wr
  import cl_pkg::*;
#(
    parameter int unsigned BUFFER_BEATS = 32,
    parameter int unsigned OUTSTANDING = 32,
    parameter int unsigned CAP = 24,
    parameter int unsigned REQ_DEPTH = 2,
    parameter int unsigned RESP_DEPTH = 2
) (
    input logic clk_i,
    input logic rst_ni,
    input logic live_i,

    output logic                            m_axi_awvalid_o,
    input  logic                            m_axi_awready_i,
    output logic     [  CL_AXI_ID_BITS-1:0] m_axi_awid_o,
    output logic     [CL_AXI_ADDR_BITS-1:0] m_axi_awaddr_o,
    output logic     [                 7:0] m_axi_awlen_o,
    output logic                            m_axi_wvalid_o,
    input  logic                            m_axi_wready_i,
    output cl_beat_t                        m_axi_wdata_o,
    output logic                            m_axi_wlast_o,
    input  logic                            m_axi_bvalid_i,
    output logic                            m_axi_bready_o,
    input  logic     [  CL_AXI_ID_BITS-1:0] m_axi_bid_i,
    input  logic     [                 1:0] m_axi_bresp_i,

    input  logic        [CL_WR_CLIENTS-1:0] wr_req_valid_i,
    output logic        [CL_WR_CLIENTS-1:0] wr_req_ready_o,
    input  cl_axi_req_t [CL_WR_CLIENTS-1:0] wr_req_i,
    input  logic        [CL_WR_CLIENTS-1:0] wr_data_valid_i,
    output logic        [CL_WR_CLIENTS-1:0] wr_data_ready_o,
    input  cl_beat_t    [CL_WR_CLIENTS-1:0] wr_data_i,
    output logic        [CL_WR_CLIENTS-1:0] wr_resp_valid_o,
    input  logic        [CL_WR_CLIENTS-1:0] wr_resp_ready_i,
    output logic        [CL_WR_CLIENTS-1:0] wr_resp_error_o,

    input  logic                     hold_b_i,
    input  logic [CL_WR_CLIENTS-1:0] allow_i,
    output logic [CL_WR_CLIENTS-1:0] issue_o,
    output logic [CL_WR_CLIENTS-1:0] done_o,
    output logic                     error_o
);

  localparam int unsigned CountBits = $clog2(BUFFER_BEATS + 1);
  localparam int unsigned ClientBits = (CL_WR_CLIENTS > 1) ? $clog2(CL_WR_CLIENTS) : 1;
  localparam int unsigned WOutDepth = 2;

  typedef logic [CountBits-1:0] count_t;
  typedef logic [ClientBits-1:0] client_t;

  // Burst whose address is issued and whose data is still to be sent
  typedef struct packed {
    client_t                          client;
    logic [CL_AXI_BURST_LEN_BITS-1:0] len;
  } w_burst_t;

  // Beat on its way to the W channel
  typedef struct packed {
    logic     last;
    cl_beat_t data;
  } w_beat_t;

  // Request side and AW channel
  logic     [        CL_WR_CLIENTS-1:0]                            grant;
  logic     [        CL_WR_CLIENTS-1:0][CL_AXI_BURST_LEN_BITS-1:0] burst_len;
  logic     [        CL_WR_CLIENTS-1:0]                            burst_last;
  count_t   [        CL_WR_CLIENTS-1:0]                            unclaimed;
  logic     [        CL_WR_CLIENTS-1:0]                            record_space;
  logic                                                            aw_take;

  // W engine
  logic                                                            order_push_ready;
  logic                                                            order_valid;
  w_burst_t                                                        order_push;
  w_burst_t                                                        order_head;
  logic                                                            w_in_flight_q;
  logic                                                            w_last_q;
  client_t                                                         w_client_q;
  logic     [CL_AXI_BURST_LEN_BITS-1:0]                            w_beat_q;
  logic                                                            w_read;
  logic                                                            w_burst_end;
  logic     [        CL_WR_CLIENTS-1:0]                            buffer_fetch;
  logic     [        CL_WR_CLIENTS-1:0]                            buffer_read;
  logic                                                            w_pop;
  logic                                                            w_push_ready;
  w_beat_t                                                         w_push;
  w_beat_t                                                         w_head;
  logic     [  $clog2(WOutDepth+1)-1:0]                            w_count;
  cl_beat_t [        CL_WR_CLIENTS-1:0]                            buffer_rdata;

  // B handling
  logic                                                            b_take;
  logic                                                            b_error;
  logic     [        CL_WR_CLIENTS-1:0]                            b_client;
  logic     [        CL_WR_CLIENTS-1:0]                            record_valid;
  logic     [        CL_WR_CLIENTS-1:0]                            record_last;
  logic     [        CL_WR_CLIENTS-1:0]                            resp_push_ready;
  logic     [        CL_WR_CLIENTS-1:0]                            resp_push;
  logic     [        CL_WR_CLIENTS-1:0]                            error_seen_q;

  // FIFO counts and the EXOKAY bit are not used
  logic     [        CL_WR_CLIENTS-1:0][        $clog2(CAP+1)-1:0] unused_record_count;
  logic     [        CL_WR_CLIENTS-1:0][ $clog2(RESP_DEPTH+1)-1:0] unused_resp_count;
  logic     [$clog2(OUTSTANDING+1)-1:0]                            unused_order_count;
  wire                                                             unused_resp;
  wire                                                             unused_ready;
  assign unused_resp = m_axi_bresp_i[0] ^ (^unused_record_count)
                       ^ (^unused_resp_count) ^ (^unused_order_count) ^ unused_ready;

  // Request fronts and AW channel
  cl_axi_request #(
      .CLIENTS  (CL_WR_CLIENTS),
      .REQ_DEPTH(REQ_DEPTH),
      .ROOM_BITS(CountBits)
  ) u_request (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .live_i        (live_i),
      .req_valid_i   (wr_req_valid_i),
      .req_ready_o   (wr_req_ready_o),
      .req_i         (wr_req_i),
      .allow_i       (allow_i),
      .record_space_i(record_space),
      .room_i        (unclaimed),
      .grant_o       (grant),
      .burst_len_o   (burst_len),
      .burst_last_o  (burst_last),
      .valid_o       (m_axi_awvalid_o),
      .ready_i       (m_axi_awready_i),
      .id_o          (m_axi_awid_o),
      .addr_o        (m_axi_awaddr_o),
      .len_o         (m_axi_awlen_o)
  );

  for (genvar c = 0; c < CL_WR_CLIENTS; c++) begin : g_client
    cl_axi_wr_buffer #(
        .BEATS(BUFFER_BEATS)
    ) u_buffer (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .live_i      (live_i),
        .data_valid_i(wr_data_valid_i[c]),
        .data_ready_o(wr_data_ready_o[c]),
        .data_i      (wr_data_i[c]),
        .unclaimed_o (unclaimed[c]),
        .claim_i     (grant[c]),
        .claim_len_i (burst_len[c]),
        .fetch_i     (buffer_fetch[c]),
        .read_i      (buffer_read[c]),
        .rdata_o     (buffer_rdata[c])
    );

    // Bursts awaiting their B response, marking the last of each request
    cl_fifo #(
        .T    (logic),
        .DEPTH(CAP)
    ) u_records (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(grant[c]),
        .push_ready_o(record_space[c]),
        .push_data_i (burst_last[c]),
        .pop_valid_o (record_valid[c]),
        .pop_ready_i (b_client[c]),
        .pop_data_o  (record_last[c]),
        .count_o     (unused_record_count[c])
    );

    cl_fifo #(
        .T    (logic),
        .DEPTH(RESP_DEPTH)
    ) u_responses (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(resp_push[c]),
        .push_ready_o(resp_push_ready[c]),
        .push_data_i (error_seen_q[c] || b_error),
        .pop_valid_o (wr_resp_valid_o[c]),
        .pop_ready_i (wr_resp_ready_i[c]),
        .pop_data_o  (wr_resp_error_o[c]),
        .count_o     (unused_resp_count[c])
    );

    assign resp_push[c] = b_client[c] && record_last[c];
  end

  // W data follows AW order and starts only after the AW handshake, which
  // some subordinates need
  assign aw_take = m_axi_awvalid_o && m_axi_awready_i;
  assign order_push = '{
          client: client_t'(m_axi_awid_o),
          len: m_axi_awlen_o[CL_AXI_BURST_LEN_BITS-1:0]
      };

  cl_fifo #(
      .T    (w_burst_t),
      .DEPTH(OUTSTANDING)
  ) u_order (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(aw_take),
      .push_ready_o(order_push_ready),
      .push_data_i (order_push),
      .pop_valid_o (order_valid),
      .pop_ready_i (w_read && w_burst_end),
      .pop_data_o  (order_head),
      .count_o     (unused_order_count)
  );

  // One beat per cycle leaves the buffers through a two-entry queue, because
  // the RAM output is only valid in the cycle after a read
  assign w_pop = m_axi_wvalid_o && m_axi_wready_i;
  assign w_read = order_valid && ((32'(w_count) + 32'(w_in_flight_q)) < (WOutDepth + 32'(w_pop)));
  assign w_burst_end = (w_beat_q == order_head.len);

  always_comb begin
    for (int unsigned c = 0; c < CL_WR_CLIENTS; c++) begin
      buffer_fetch[c] = order_valid && (order_head.client == client_t'(c));
      buffer_read[c]  = w_read && (order_head.client == client_t'(c));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_in_flight_q <= 1'b0;
      w_last_q <= 1'b0;
      w_client_q <= '0;
      w_beat_q <= '0;
    end else begin
      w_in_flight_q <= w_read;
      if (w_read) begin
        w_last_q   <= w_burst_end;
        w_client_q <= order_head.client;
        w_beat_q   <= w_burst_end ? '0 : w_beat_q + 1'b1;
      end
    end
  end

  assign w_push = '{last: w_last_q, data: buffer_rdata[w_client_q]};

  cl_fifo #(
      .T    (w_beat_t),
      .DEPTH(WOutDepth)
  ) u_w_out (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(w_in_flight_q),
      .push_ready_o(w_push_ready),
      .push_data_i (w_push),
      .pop_valid_o (m_axi_wvalid_o),
      .pop_ready_i (m_axi_wready_i),
      .pop_data_o  (w_head),
      .count_o     (w_count)
  );

  assign m_axi_wdata_o = w_head.data;
  assign m_axi_wlast_o = w_head.last;

  // B responses, held off while an earlier error report is pending
  assign m_axi_bready_o = live_i && !hold_b_i && (resp_push_ready == '1);
  assign b_take = m_axi_bvalid_i && m_axi_bready_o;
  assign b_error = m_axi_bresp_i[1];

  always_comb begin
    for (int unsigned c = 0; c < CL_WR_CLIENTS; c++) begin
      b_client[c] = b_take && (m_axi_bid_i == CL_AXI_ID_BITS'(c));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_seen_q <= '0;
    end else begin
      for (int unsigned c = 0; c < CL_WR_CLIENTS; c++) begin
        if (b_client[c]) error_seen_q[c] <= !record_last[c] && (error_seen_q[c] || b_error);
      end
    end
  end

  assign issue_o = grant;
  assign done_o  = b_client;
  assign error_o = b_take && b_error;

  `CL_ASSERT_STABLE(cl_axi_wr_w_stable, m_axi_wvalid_o, m_axi_wready_i, {m_axi_wdata_o,
                                                                         m_axi_wlast_o})
  `CL_ASSERT(cl_axi_wr_w_room, w_in_flight_q |-> w_push_ready)
  `CL_ASSERT(cl_axi_wr_bid_known, b_take |-> (32'(m_axi_bid_i) < CL_WR_CLIENTS))
  `CL_ASSERT(cl_axi_wr_b_expected, b_take |-> ((b_client & ~record_valid) == '0))
  `CL_ASSERT(cl_axi_wr_order_room, aw_take |-> order_push_ready)
`ifndef CL_NO_ASSERT
  logic outputs_quiet;
  assign outputs_quiet = !(m_axi_awvalid_o || m_axi_wvalid_o || m_axi_bready_o
                           || (wr_req_ready_o != '0) || (wr_data_ready_o != '0));
  `CL_ASSERT(cl_axi_wr_quiet_before_live, !live_i |-> outputs_quiet)

  // Shadow queue of AW lengths: every burst gets exactly len + 1 W beats with
  // wlast on the last one
  logic                             check_valid;
  logic [CL_AXI_BURST_LEN_BITS-1:0] check_len;
  logic [CL_AXI_BURST_LEN_BITS-1:0] check_sent_q;
  logic                             unused_check_ready;
  logic [$clog2(OUTSTANDING+1)-1:0] unused_check_count;
  wire                              unused_check;
  assign unused_check = unused_check_ready ^ (^unused_check_count);

  cl_fifo #(
      .T    (logic [CL_AXI_BURST_LEN_BITS-1:0]),
      .DEPTH(OUTSTANDING)
  ) u_wlast_check (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(aw_take),
      .push_ready_o(unused_check_ready),
      .push_data_i (m_axi_awlen_o[CL_AXI_BURST_LEN_BITS-1:0]),
      .pop_valid_o (check_valid),
      .pop_ready_i (w_pop && m_axi_wlast_o),
      .pop_data_o  (check_len),
      .count_o     (unused_check_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_sent_q <= '0;
    end else if (w_pop) begin
      check_sent_q <= m_axi_wlast_o ? '0 : check_sent_q + 1'b1;
    end
  end

  `CL_ASSERT(cl_axi_wr_w_after_aw, w_pop |-> check_valid)
  `CL_ASSERT(cl_axi_wr_wlast_position, w_pop |-> (m_axi_wlast_o == (check_sent_q == check_len)))
  assign unused_ready = 1'b0;
`else
  assign unused_ready = order_push_ready ^ w_push_ready ^ (^record_valid);
`endif

  for (genvar c = 0; c < CL_WR_CLIENTS; c++) begin : g_client_check
    `CL_ASSERT_STABLE(cl_axi_wr_req_stable, wr_req_valid_i[c], wr_req_ready_o[c], wr_req_i[c])
    `CL_ASSERT_STABLE(cl_axi_wr_resp_stable, wr_resp_valid_o[c], wr_resp_ready_i[c],
                      wr_resp_error_o[c])
  end

endmodule
