// Outstanding burst accounting
//
// Every client may keep RESERVED bursts outstanding at any time, and takes
// bursts beyond that from a shared pool of OUTSTANDING - 4 * RESERVED, up to
// CAP in all. A read and a write can both issue in one cycle, so the write
// side sees the pool after the read side has taken its slot.
`include "cl_assert.svh"

module cl_axi_credit
  import cl_pkg::*;
#(
    parameter int unsigned OUTSTANDING = 32,
    parameter int unsigned RESERVED = 4,
    parameter int unsigned CAP = 24
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic [CL_RD_CLIENTS-1:0] rd_issue_i,
    input  logic [CL_RD_CLIENTS-1:0] rd_done_i,
    output logic [CL_RD_CLIENTS-1:0] rd_allow_o,

    input  logic [CL_WR_CLIENTS-1:0] wr_issue_i,
    input  logic [CL_WR_CLIENTS-1:0] wr_done_i,
    output logic [CL_WR_CLIENTS-1:0] wr_allow_o
);

  localparam int unsigned Clients = CL_RD_CLIENTS + CL_WR_CLIENTS;
  localparam int unsigned Shared = OUTSTANDING - Clients * RESERVED;
  localparam int unsigned CountBits = $clog2(OUTSTANDING + 1);
  localparam int unsigned ClientBits = $clog2(Clients);
  localparam int unsigned SumBits = CountBits + ClientBits;

  typedef logic [CountBits-1:0] count_t;
  typedef logic [SumBits-1:0] sum_t;

  count_t [Clients-1:0] count_q;
  logic   [Clients-1:0] issue;
  logic   [Clients-1:0] done;
  logic   [Clients-1:0] under_reserve;
  logic   [Clients-1:0] under_cap;
  sum_t                 shared_used;
  logic                 rd_shared_take;
  logic                 rd_pool_open;
  logic                 wr_pool_open;

  assign issue = {wr_issue_i, rd_issue_i};
  assign done  = {wr_done_i, rd_done_i};

  always_comb begin
    shared_used = '0;
    for (int unsigned c = 0; c < Clients; c++) begin
      under_reserve[c] = (count_q[c] < count_t'(RESERVED));
      under_cap[c] = (count_q[c] < count_t'(CAP));
      if (!under_reserve[c]) shared_used += sum_t'(count_q[c]) - sum_t'(RESERVED);
    end
  end

  assign rd_pool_open   = (shared_used < sum_t'(Shared));
  assign rd_shared_take = ((rd_issue_i & ~under_reserve[CL_RD_CLIENTS-1:0]) != '0);
  assign wr_pool_open   = ((shared_used + sum_t'(rd_shared_take)) < sum_t'(Shared));

  always_comb begin
    for (int unsigned c = 0; c < CL_RD_CLIENTS; c++) begin
      rd_allow_o[c] = under_reserve[c] || (under_cap[c] && rd_pool_open);
    end
    for (int unsigned c = 0; c < CL_WR_CLIENTS; c++) begin
      wr_allow_o[c] = under_reserve[CL_RD_CLIENTS+c]
                      || (under_cap[CL_RD_CLIENTS+c] && wr_pool_open);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      for (int unsigned c = 0; c < Clients; c++) begin
        count_q[c] <= count_q[c] + count_t'(issue[c]) - count_t'(done[c]);
      end
    end
  end

  `CL_ASSERT_INIT(cl_axi_credit_split,
                  (Clients * RESERVED <= OUTSTANDING) && (CAP >= RESERVED) && (CAP <= OUTSTANDING))
`ifndef CL_NO_ASSERT
  sum_t total;
  always_comb begin
    total = '0;
    for (int unsigned c = 0; c < Clients; c++) total += sum_t'(count_q[c]);
  end
  `CL_ASSERT(cl_axi_credit_total, total <= sum_t'(OUTSTANDING))
`endif
  `CL_ASSERT(cl_axi_credit_shared, shared_used <= sum_t'(Shared))
  for (genvar c = 0; c < Clients; c++) begin : g_client_check
    `CL_ASSERT(cl_axi_credit_cap, count_q[c] <= count_t'(CAP))
    `CL_ASSERT(cl_axi_credit_done_outstanding, done[c] |-> (count_q[c] != '0))
  end
  for (genvar c = 0; c < CL_RD_CLIENTS; c++) begin : g_rd_issue_check
    `CL_ASSERT(cl_axi_credit_rd_allowed, rd_issue_i[c] |-> rd_allow_o[c])
  end
  for (genvar c = 0; c < CL_WR_CLIENTS; c++) begin : g_wr_issue_check
    `CL_ASSERT(cl_axi_credit_wr_allowed, wr_issue_i[c] |-> wr_allow_o[c])
  end

endmodule
