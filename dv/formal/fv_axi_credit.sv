// Outstanding burst limits of cl_axi_credit
`include "cl_assert.svh"

module fv_axi_credit
  import cl_pkg::*;
(
    input logic                     clk_i,
    input logic [CL_RD_CLIENTS-1:0] rd_issue_i,
    input logic [CL_RD_CLIENTS-1:0] rd_done_i,
    input logic [CL_WR_CLIENTS-1:0] wr_issue_i,
    input logic [CL_WR_CLIENTS-1:0] wr_done_i
);

  localparam int unsigned Outstanding = 32;
  localparam int unsigned Reserved = 4;
  localparam int unsigned Cap = 24;
  localparam int unsigned Clients = CL_RD_CLIENTS + CL_WR_CLIENTS;

  logic                          rst_ni;
  logic [CL_RD_CLIENTS-1:0]      rd_allow;
  logic [CL_WR_CLIENTS-1:0]      wr_allow;
  logic [      Clients-1:0]      issue;
  logic [      Clients-1:0]      done;
  logic [      Clients-1:0]      allow;
  logic [      Clients-1:0][5:0] held_q;

  fv_reset u_reset (
      .clk_i    (clk_i),
      .restart_i(1'b0),
      .rst_no   (rst_ni)
  );

  cl_axi_credit #(
      .OUTSTANDING(Outstanding),
      .RESERVED   (Reserved),
      .CAP        (Cap)
  ) u_credit (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .rd_issue_i(rd_issue_i),
      .rd_done_i (rd_done_i),
      .rd_allow_o(rd_allow),
      .wr_issue_i(wr_issue_i),
      .wr_done_i (wr_done_i),
      .wr_allow_o(wr_allow)
  );

  assign issue = {wr_issue_i, rd_issue_i};
  assign done  = {wr_done_i, rd_done_i};
  assign allow = {wr_allow, rd_allow};

  // Bursts each client really has outstanding
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      for (int c = 0; c < Clients; c++) begin
        held_q[c] <= held_q[c] + 6'(issue[c]) - 6'(done[c]);
      end
    end
  end

  // cl_axi issues at most one read and one write burst a cycle
  logic one_issue;
  logic issue_allowed;
  logic done_outstanding;
  logic within_total;
  logic within_cap;
  logic reserve_kept;
  logic pool_kept;
  int   total;
  int   pool;

  always_comb begin
    issue_allowed = 1'b1;
    done_outstanding = 1'b1;
    within_cap = 1'b1;
    reserve_kept = 1'b1;
    total = 0;
    pool = 0;
    for (int c = 0; c < Clients; c++) begin
      if (issue[c] && !allow[c]) issue_allowed = 1'b0;
      if (done[c] && (held_q[c] == '0)) done_outstanding = 1'b0;
      if (int'(held_q[c]) > Cap) within_cap = 1'b0;
      if ((int'(held_q[c]) < Reserved) && !allow[c]) reserve_kept = 1'b0;
      total += int'(held_q[c]);
      if (int'(held_q[c]) > Reserved) pool += int'(held_q[c]) - Reserved;
    end
    within_total = (total <= Outstanding);
    one_issue = ((rd_issue_i & (rd_issue_i - 1'b1)) == '0) && ((wr_issue_i & (wr_issue_i - 1'b1)) == '0);
    pool_kept = (pool <= Outstanding - Clients * Reserved);
  end

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      assume (one_issue);
      assume (issue_allowed);
      assume (done_outstanding);
      assert (within_total);
      assert (pool_kept);
      assert (within_cap);
      assert (reserve_kept);
      for (int c = 0; c < Clients; c++) begin
        assert (6'(u_credit.count_q[c]) == held_q[c]);
      end
    end
  end
`else
  `CL_ASSERT(fv_axi_credit_one_issue, one_issue)
  `CL_ASSERT(fv_axi_credit_issue_allowed, issue_allowed)
  `CL_ASSERT(fv_axi_credit_done_outstanding, done_outstanding)
  `CL_ASSERT(fv_axi_credit_total, within_total)
  `CL_ASSERT(fv_axi_credit_pool, pool_kept)
  `CL_ASSERT(fv_axi_credit_cap, within_cap)
  `CL_ASSERT(fv_axi_credit_reserve, reserve_kept)
`endif

endmodule
