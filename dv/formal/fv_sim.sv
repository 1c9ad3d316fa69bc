// Random stimulus for the proof harnesses, run in Verilator with their
// concurrent assertions. Each driver keeps to the harness assumptions.
module fv_sim;

  localparam int unsigned Cycles = 200000;

  logic       clk = 1'b0;
  int         seed;
  int         cycle = 0;

  // cl_fifo
  logic       fifo_push_valid;
  logic [3:0] fifo_push_data;
  logic       fifo_pop_ready;
  logic [3:0] fifo_pick;

  // cl_arb_rr
  logic [3:0] arb_req = '0;
  logic       arb_accept = 1'b0;
  int         arb_unaccepted = 0;
  logic [3:0] arb_served = '0;

  // cl_axi_credit
  logic [1:0] rd_issue = '0;
  logic [1:0] rd_done = '0;
  logic [1:0] wr_issue = '0;
  logic [1:0] wr_done = '0;
  int         held               [4] = '{0, 0, 0, 0};

  fv_fifo u_fifo (
      .clk_i       (clk),
      .push_valid_i(fifo_push_valid),
      .push_data_i (fifo_push_data),
      .pop_ready_i (fifo_pop_ready),
      .pick_i      (fifo_pick)
  );

  fv_arb_rr u_arb (
      .clk_i   (clk),
      .req_i   (arb_req),
      .accept_i(arb_accept)
  );

  fv_axi_credit u_credit (
      .clk_i     (clk),
      .rd_issue_i(rd_issue),
      .rd_done_i (rd_done),
      .wr_issue_i(wr_issue),
      .wr_done_i (wr_done)
  );

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    fifo_pick = 4'($urandom_range(0, 15));
  end

  always #5 clk = !clk;

  // Inputs change after the rising edge, from the state the harness shows
  always @(posedge clk) begin
    #1;
    cycle++;
    fifo_push_valid = 1'($urandom_range(0, 1));
    fifo_push_data  = 4'($urandom);
    fifo_pop_ready  = ($urandom_range(0, 3) != 0);

    // Requests stay up until served, a grant is taken within two cycles
    for (int i = 0; i < 4; i++) begin
      if (!arb_req[i] || arb_served[i]) arb_req[i] = ($urandom_range(0, 2) == 0);
    end
    #1;
    arb_accept = (u_arb.grant != '0) && ((arb_unaccepted == 2) || ($urandom_range(0, 1) == 1));
    arb_unaccepted = ((u_arb.grant != '0) && !arb_accept) ? arb_unaccepted + 1 : 0;
    arb_served = arb_accept ? u_arb.grant : '0;

    // One read and one write issue a cycle, only when allowed
    rd_issue = '0;
    wr_issue = '0;
    rd_done = '0;
    wr_done = '0;
    begin
      int c;
      c = $urandom_range(0, 1);
      if (u_credit.rd_allow[c] && ($urandom_range(0, 2) != 0)) rd_issue[c] = 1'b1;
      // The write side sees the pool after this cycle's read
      #1;
      c = $urandom_range(0, 1);
      if (u_credit.wr_allow[c] && ($urandom_range(0, 2) != 0)) wr_issue[c] = 1'b1;
    end
    for (int c = 0; c < 2; c++) begin
      if ((held[c] != 0) && ($urandom_range(0, 3) == 0)) rd_done[c] = 1'b1;
      if ((held[2+c] != 0) && ($urandom_range(0, 3) == 0)) wr_done[c] = 1'b1;
    end
    for (int c = 0; c < 2; c++) begin
      held[c] += int'(rd_issue[c]) - int'(rd_done[c]);
      held[2+c] += int'(wr_issue[c]) - int'(wr_done[c]);
    end
    if (cycle == Cycles) begin
      $display("fv_sim: %0d cycles, seed %0d, 0 assertion failures", Cycles, seed);
      $finish;
    end
  end

endmodule
